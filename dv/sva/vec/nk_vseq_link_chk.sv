// ============================================================================
// nk_vseq_link_chk.sv : linked reshuffle order and closing
// ============================================================================

module nk_vseq_link_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        link_q,
    input logic        link_i_on_q,
    input logic        link_i_alive_q,
    input logic        link_i_mac_q,
    input logic        link_i_pick_q,
    input logic        link_r_pick_q,
    input logic        link_reads_q,
    input logic        link_tail_q,
    input logic [ 6:0] link_base_q,
    input logic [ 6:0] link_end_q,
    input logic [ 7:0] link_i_limit,
    input logic [ 7:0] valid_q,
    input logic [ 2:0] done,
    input logic [ 8:0] done_slot,
    input logic [ 2:0] go,
    input logic [ 2:0] pick,
    input logic [ 2:0] reads1,
    input logic [ 2:0] reads2,
    input logic [ 2:0] reads2_pair,
    input logic [ 2:0] writes,
    input logic [ 2:0] scratch,
    input logic [ 2:0] first,
    input logic [ 2:0] reduces,
    input logic [20:0] src1,
    input logic [20:0] src2,
    input logic [20:0] dst
);

  localparam int WORDS = 64;
  localparam int XL = 2;
  localparam int FIFO_DEPTH = 16;

  // With no other slot in flight, the words left after the instruction's
  // last done each take one cross-lane micro-operation, 16 at most.
  localparam int CLOSE_LIMIT = 256;

  function automatic logic [WORDS-1:0] word_bit(input logic [6:0] word);
    word_bit = word[6] ? '0 : (WORDS'(1) << word[5:0]);
  endfunction

  logic [WORDS-1:0] link_range;

  always_comb begin
    for (int w = 0; w < WORDS; w++) link_range[w] = (w >= link_base_q) && (w < link_end_q);
  end

  // ---------------------------------------------------------------- linked reads
  // Words of the link range that the instruction's micro-operation reads as
  // vs1 or vs2. A reduction reads its vs1 word on the first step only.
  logic [1:0] linked_go;
  logic [WORDS-1:0] go_reads[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      linked_go[p] = go[p] && link_q && link_i_alive_q && (pick[p] == link_i_pick_q) &&
          ((p == 1) == link_i_mac_q);
      go_reads[p] = '0;
      if (reads1[p] && !(reduces[p] && !first[p])) go_reads[p] |= word_bit(src1[7*p+:7]);
      if (reads2[p]) go_reads[p] |= word_bit(src2[7*p+:7]);
      if (reads2_pair[p]) go_reads[p] |= word_bit(src2[7*p+:7] + 7'd1);
      go_reads[p] &= link_range;
      if (!linked_go[p]) go_reads[p] = '0;
    end
  end

  // Dones of a port come in issue order, so each port keeps the read words
  // of its micro-operations between issue and done.
  logic [WORDS-1:0] fifo[2][FIFO_DEPTH];
  int wr_ptr[2];
  int rd_ptr[2];
  int count[2];
  logic [WORDS-1:0] pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < 2; p++) begin
        wr_ptr[p] <= 0;
        rd_ptr[p] <= 0;
        count[p]  <= 0;
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (go[p]) begin
          fifo[p][wr_ptr[p]] <= go_reads[p];
          wr_ptr[p] <= (wr_ptr[p] + 1) % FIFO_DEPTH;
        end
        if (done[p]) rd_ptr[p] <= (rd_ptr[p] + 1) % FIFO_DEPTH;
        count[p] <= count[p] + int'(go[p]) - int'(done[p]);
      end
    end
  end

  always_comb begin
    pending = '0;
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < FIFO_DEPTH; e++) begin
        if (((e - rd_ptr[p] + FIFO_DEPTH) % FIFO_DEPTH) < count[p]) pending |= fifo[p][e];
      end
    end
  end

  // ---------------------------------------------------------------- conversions in place
  logic conv_go;
  logic [WORDS-1:0] conv_word;
  logic [WORDS-1:0] converted_q;

  assign conv_go = go[XL] && link_q && (pick[XL] == link_r_pick_q) && writes[XL] && !scratch[XL] &&
      ((word_bit(dst[7*XL+:7]) & link_range) != '0);
  assign conv_word = word_bit(dst[7*XL+:7]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      converted_q <= '0;
    end else if (!link_q) begin
      converted_q <= '0;
    end else if (conv_go) begin
      converted_q <= converted_q | conv_word;
    end
  end

  // A word is rewritten in place only after every linked micro-operation
  // that reads it in the old layout is done, and none reads it later. A
  // linked vwredsum seed is converted back for the later steps, which read
  // it in the new layout, so only the first rule applies to it.
  a_link_readers_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conv_go |-> ((pending | go_reads[0] | go_reads[1]) & conv_word) == '0)
  else $error("nk_vseq: linked reshuffle rewrites word %0d before its reader is done",
              dst[7*XL+:7]);
  a_link_no_late_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_reads_q |-> ((go_reads[0] | go_reads[1]) & converted_q) == '0)
  else $error("nk_vseq: linked micro-operation reads a word already rewritten");

  // ---------------------------------------------------------------- closing
  // After the instruction's last done, a link with nothing else in flight
  // closes within CLOSE_LIMIT cycles.
  int close_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_wait <= 0;
    end else if (link_q && link_i_on_q && !link_i_alive_q &&
                 (valid_q == (8'd1 << (2 * XL + int'(link_r_pick_q))))) begin
      close_wait <= close_wait + 1;
    end else if (!link_q) begin
      close_wait <= 0;
    end
  end

  a_link_closes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_wait < CLOSE_LIMIT)
  else $error("nk_vseq: link open %0d cycles after its instruction", close_wait);

  // The instruction left words that its own progress never released.
  c_link_left_words :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    link_q && link_i_alive_q && !valid_q[{1'b0, link_i_mac_q, link_i_pick_q}] && !link_tail_q &&
    (link_i_limit < {1'b0, link_end_q}));

endmodule

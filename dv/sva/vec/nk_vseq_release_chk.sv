// ============================================================================
// nk_vseq_release_chk.sv : done pointers against later micro-operations
// ============================================================================

module nk_vseq_release_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       alloc_i,
    input logic       alloc_pick_i,
    input logic [4:0] alloc_vs1_i,
    input logic [6:0] alloc_dst_lo_i,
    input logic [6:0] alloc_dst_hi_i,
    input logic [6:0] alloc_src1_hi_i,
    input logic [6:0] alloc_src2_lo_i,
    input logic [6:0] alloc_src2_hi_i,
    input logic       go,
    input logic       issue_pick_q,
    input logic [6:0] issue_dst_q,
    input logic [6:0] issue_src1_q,
    input logic [6:0] issue_src2_q,
    input logic [6:0] issue_guard_word_q,
    input logic       issue_dst_pair_q,
    input logic       issue_reads1_q,
    input logic       issue_reads2_q,
    input logic       issue_reads2_pair_q,
    input logic       issue_writes_q,
    input logic       issue_guard_q,
    input logic       issue_first_q,
    input logic       issue_reduces,
    input logic       issue_write_en,
    input logic [6:0] issue_written_q,
    input logic [6:0] issue_read1_q,
    input logic [6:0] issue_read2_q,
    input logic       keeps_vs1,
    input logic       issue_scalar
);

  localparam int WORDS = 64;

  function automatic logic [WORDS-1:0] word_bit(input logic [6:0] word);
    word_bit = word[6] ? '0 : (WORDS'(1) << word[5:0]);
  endfunction

  function automatic logic [WORDS-1:0] word_range(input logic [6:0] lo, input logic [6:0] hi);
    for (int w = 0; w < WORDS; w++) word_range[w] = (w >= lo) && (w < hi);
  endfunction

  function automatic logic [WORDS-1:0] words_from(input logic [6:0] limit);
    for (int w = 0; w < WORDS; w++) words_from[w] = w >= limit;
  endfunction

  // ---------------------------------------------------------------- slot ranges and pointers
  // Every pointer that a micro-operation of a slot has issued takes effect
  // at its done, which can come before a later micro-operation of the slot
  // completes. A later one may therefore touch only words at or above every
  // pointer issued before it.
  logic [WORDS-1:0] src1_range[2];
  logic [WORDS-1:0] src2_range[2];
  logic [WORDS-1:0] dst_range [2];
  logic [     6:0] read1_max [2];
  logic [     6:0] read2_max [2];
  logic [     6:0] written_max[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < 2; k++) begin
        src1_range[k]  <= '0;
        src2_range[k]  <= '0;
        dst_range[k]   <= '0;
        read1_max[k]   <= '0;
        read2_max[k]   <= '0;
        written_max[k] <= '0;
      end
    end else begin
      if (go) begin
        if (issue_read1_q > read1_max[issue_pick_q]) read1_max[issue_pick_q] <= issue_read1_q;
        if (issue_read2_q > read2_max[issue_pick_q]) read2_max[issue_pick_q] <= issue_read2_q;
        if (issue_write_en && (issue_written_q > written_max[issue_pick_q])) begin
          written_max[issue_pick_q] <= issue_written_q;
        end
      end
      if (alloc_i) begin
        src1_range[alloc_pick_i]  <= keeps_vs1 ? word_range({1'b0, alloc_vs1_i, 1'b0}, alloc_src1_hi_i) : '0;
        src2_range[alloc_pick_i]  <= word_range(alloc_src2_lo_i, alloc_src2_hi_i);
        dst_range[alloc_pick_i]   <= word_range(alloc_dst_lo_i, alloc_dst_hi_i);
        read1_max[alloc_pick_i]   <= '0;
        read2_max[alloc_pick_i]   <= '0;
        written_max[alloc_pick_i] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------- words still held
  logic [WORDS-1:0] held_write;
  logic [WORDS-1:0] held_read;

  assign held_write = dst_range[issue_pick_q] & words_from(written_max[issue_pick_q]);
  assign held_read  = held_write
      | (src1_range[issue_pick_q] & words_from(read1_max[issue_pick_q]))
      | (src2_range[issue_pick_q] & words_from(read2_max[issue_pick_q]));

  // ---------------------------------------------------------------- words touched
  // A reduction step after the first leaves its vs1 word unread, because the
  // lane takes the seed on the first step only. The cross-lane slots keep no
  // vs1 set, and a scalar result there holds a function code in vs1.
  logic [WORDS-1:0] touch_read;
  logic [WORDS-1:0] touch_write;

  always_comb begin
    touch_read  = '0;
    touch_write = '0;
    if (issue_reads1_q && !(issue_reduces && !issue_first_q) && (keeps_vs1 || !issue_scalar)) begin
      touch_read |= word_bit(issue_src1_q);
    end
    if (issue_reads2_q) touch_read |= word_bit(issue_src2_q);
    if (issue_reads2_pair_q) touch_read |= word_bit(issue_src2_q + 7'd1);
    if (issue_writes_q) touch_write |= word_bit(issue_dst_q);
    if (issue_dst_pair_q) touch_write |= word_bit(issue_dst_q + 7'd1);
    if (issue_guard_q) touch_write |= word_bit(issue_guard_word_q);
  end

  a_reads_still_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go |-> (touch_read & ~held_read) == '0)
  else $error("nk_vseq: a micro-operation reads words %h that its slot has released",
              touch_read & ~held_read);
  a_writes_still_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go |-> (touch_write & ~held_write) == '0)
  else $error("nk_vseq: a micro-operation writes words %h that its slot has released",
              touch_write & ~held_write);

endmodule

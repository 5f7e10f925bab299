// ============================================================================
// nk_vlsu_store.v : store data stages, local words and remote windows
// ============================================================================

module nk_vlsu_store (
    clk_i,
    rst_ni,
    group_valid_i,
    group_ready_o,
    group_slot_i,
    group_index_i,
    group_en_i,
    group_addr_i,
    group_data_i,
    layouts_i,
    gends_i,
    lo_words_i,
    hi_words_i,
    locals_i,
    strides_i,
    wants_lreq_o,
    lreq_free_i,
    lreq_go_o,
    lreq_full_o,
    lreq_slot_o,
    lreq_addr_o,
    lreq_count_o,
    lreq_mask_o,
    lreq_wdata_o,
    remote_valid_o,
    remote_last_o,
    remote_ready_i,
    remote_word_o,
    remote_data_o,
    remote_mask_o,
    elem_valid_o,
    elem_ready_i,
    elem_data_o,
    elem_en_o,
    flushed_o,
    quiet_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_vec.vh"

  localparam WORD_ADDR_W = NK_PADDR_W - NK_BANK_LSB;
  localparam GROUP_BYTES = NK_GROUP_W / 8;
  localparam GROUPS_W = 5;
  localparam WIN_WORDS = 5;
  localparam WIN_W = WIN_WORDS * NK_WORD_W;
  localparam WIN_BYTES = WIN_WORDS * NK_WORD_BYTES;

  input wire clk_i;
  input wire rst_ni;
  input wire group_valid_i;
  output wire group_ready_o;
  input wire group_slot_i;
  input wire [GROUPS_W-1:0] group_index_i;
  input wire [GROUP_BYTES-1:0] group_en_i;
  input wire [NK_PADDR_W-1:0] group_addr_i;
  input wire [NK_GROUP_W-1:0] group_data_i;
  input wire [2*8*3-1:0] layouts_i;
  input wire [2*GROUPS_W-1:0] gends_i;
  input wire [2*WORD_ADDR_W-1:0] lo_words_i;
  input wire [2*WORD_ADDR_W-1:0] hi_words_i;
  input wire [1:0] locals_i;
  input wire [1:0] strides_i;
  output wire wants_lreq_o;
  input wire lreq_free_i;
  output wire lreq_go_o;
  output wire lreq_full_o;
  output wire lreq_slot_o;
  output wire [NK_PADDR_W-1:0] lreq_addr_o;
  output wire [3:0] lreq_count_o;
  output wire [NK_BLOCK_BYTES-1:0] lreq_mask_o;
  output wire [NK_BLOCK_W-1:0] lreq_wdata_o;
  output wire remote_valid_o;
  output wire remote_last_o;
  input wire remote_ready_i;
  output wire [WORD_ADDR_W-1:0] remote_word_o;
  output wire [WIN_W-1:0] remote_data_o;
  output wire [WIN_BYTES-1:0] remote_mask_o;
  output wire elem_valid_o;
  input wire elem_ready_i;
  output wire [NK_GROUP_W-1:0] elem_data_o;
  output wire [GROUP_BYTES-1:0] elem_en_o;
  output reg [1:0] flushed_o;
  output wire quiet_o;

  // ==========================================================================
  // Stage 1: the group as read from the lanes
  // ==========================================================================

  reg st1_valid_q;
  reg st1_slot_q;
  reg [GROUPS_W-1:0] st1_index_q;
  reg [GROUP_BYTES-1:0] st1_en_q;
  reg [NK_PADDR_W-1:0] st1_addr_q;
  reg [NK_GROUP_W-1:0] st1_data_q;

  wire st2_free;
  wire st1_strided = strides_i[st1_slot_q];
  wire st1_free = !st1_valid_q || (st1_strided ? elem_ready_i : st2_free);
  wire st1_take = group_valid_i && st1_free;

  assign group_ready_o = st1_free;

  wire [NK_GROUP_W-1:0] st1_mem;
  wire [8*3-1:0] st1_layouts = layouts_i[st1_slot_q*8*3+:8*3];

  nk_vlsu_unpack u_unpack (
      .layout_i(st1_layouts[3*st1_index_q[3:1]+:3]),
      .lane_i  (st1_data_q),
      .mem_o   (st1_mem)
  );

  // a strided store leaves here for the element engine
  assign elem_valid_o = st1_valid_q && st1_strided;
  assign elem_data_o  = st1_mem;
  assign elem_en_o    = st1_en_q;

  // place the 32 group bytes at their offset in a five-word window
  wire [WIN_W-1:0] st1_window = {{(WIN_W - NK_GROUP_W) {1'b0}}, st1_mem} << {st1_addr_q[2:0], 3'd0};
  wire [WIN_BYTES-1:0] st1_window_mask = {{(WIN_BYTES - GROUP_BYTES) {1'b0}}, st1_en_q}
                                      << st1_addr_q[2:0];
  wire st1_last = (st1_index_q + 1'b1) == gends_i[st1_slot_q*GROUPS_W+:GROUPS_W];

  // ==========================================================================
  // Stage 2: the memory window
  // ==========================================================================

  // A local store request holds up to four words; the first is merged with
  // the word carried from the previous group, and the window's fifth word
  // is carried on. The last group flushes the carried word on its own.
  reg st2_valid_q;
  reg st2_slot_q;
  reg st2_last_q;
  reg [WORD_ADDR_W-1:0] st2_word_q;
  reg [WIN_W-1:0] st2_window_q;
  reg [WIN_BYTES-1:0] st2_mask_q;
  reg [NK_WORD_W-1:0] carry_q;
  reg [NK_WORD_BYTES-1:0] carry_mask_q;
  reg flush_q;
  reg flush_slot_q;
  reg [WORD_ADDR_W-1:0] flush_word_q;

  wire [WORD_ADDR_W-1:0] st2_lo_word = lo_words_i[st2_slot_q*WORD_ADDR_W+:WORD_ADDR_W];
  wire [WORD_ADDR_W-1:0] st2_hi_word = hi_words_i[st2_slot_q*WORD_ADDR_W+:WORD_ADDR_W];
  wire [WORD_ADDR_W-1:0] st2_start = (st2_word_q < st2_lo_word) ? st2_lo_word : st2_word_q;
  wire [WORD_ADDR_W-1:0] st2_top = st2_word_q + 37'd3;
  wire [WORD_ADDR_W-1:0] st2_end = (st2_top < st2_hi_word) ? st2_top : st2_hi_word;
  wire st2_any = st2_end >= st2_start;
  wire [3:0] st2_span = st2_end[3:0] - st2_start[3:0] + 4'd1;
  wire [2:0] st2_skip = st2_start[2:0] - st2_word_q[2:0];
  wire [WIN_W-1:0] st2_merged = {
    st2_window_q[WIN_W-1:NK_WORD_W], st2_window_q[NK_WORD_W-1:0] | carry_q
  };
  wire [WIN_BYTES-1:0] st2_merged_mask = {
    st2_mask_q[WIN_BYTES-1:NK_WORD_BYTES], st2_mask_q[NK_WORD_BYTES-1:0] | carry_mask_q
  };
  // The first word of an access lies at most four words into its group.
  reg [WIN_W-1:0] st2_selected;
  reg [WIN_BYTES-1:0] st2_selected_mask;

  always @(*) begin
    case (st2_skip)
      3'd0: begin
        st2_selected      = st2_merged;
        st2_selected_mask = st2_merged_mask;
      end
      3'd1: begin
        st2_selected      = {{(1 * NK_WORD_W) {1'b0}}, st2_merged[WIN_W-1:1*NK_WORD_W]};
        st2_selected_mask = {{(1 * NK_WORD_BYTES) {1'b0}}, st2_merged_mask[WIN_BYTES-1:1*NK_WORD_BYTES]};
      end
      3'd2: begin
        st2_selected      = {{(2 * NK_WORD_W) {1'b0}}, st2_merged[WIN_W-1:2*NK_WORD_W]};
        st2_selected_mask = {{(2 * NK_WORD_BYTES) {1'b0}}, st2_merged_mask[WIN_BYTES-1:2*NK_WORD_BYTES]};
      end
      3'd3: begin
        st2_selected      = {{(3 * NK_WORD_W) {1'b0}}, st2_merged[WIN_W-1:3*NK_WORD_W]};
        st2_selected_mask = {{(3 * NK_WORD_BYTES) {1'b0}}, st2_merged_mask[WIN_BYTES-1:3*NK_WORD_BYTES]};
      end
      default: begin
        st2_selected      = {{(4 * NK_WORD_W) {1'b0}}, st2_merged[WIN_W-1:4*NK_WORD_W]};
        st2_selected_mask = {{(4 * NK_WORD_BYTES) {1'b0}}, st2_merged_mask[WIN_BYTES-1:4*NK_WORD_BYTES]};
      end
    endcase
  end
  wire st2_local = locals_i[st2_slot_q];

  wire st2_lreq_go = st2_valid_q && st2_local && lreq_free_i && !flush_q;
  wire flush_go = flush_q && lreq_free_i;
  wire st2_remote_go = st2_valid_q && !st2_local && remote_ready_i;

  assign st2_free = !st2_valid_q || st2_lreq_go || st2_remote_go;
  assign wants_lreq_o = (st2_valid_q && st2_local) || flush_q;

  // ---------------------------------------------------------------- local request
  assign lreq_go_o = st2_lreq_go || flush_go;
  assign lreq_full_o = flush_go ? (|carry_mask_q) : st2_any;
  assign lreq_slot_o = flush_go ? flush_slot_q : st2_slot_q;
  assign lreq_addr_o = {flush_go ? flush_word_q : st2_start, 3'd0};
  assign lreq_count_o = flush_go ? 4'd1 : (st2_any ? st2_span : 4'd0);
  assign lreq_mask_o  = flush_go ? {{(NK_BLOCK_BYTES - NK_WORD_BYTES) {1'b0}}, carry_mask_q}
                                 : {{(NK_BLOCK_BYTES - WIN_BYTES) {1'b0}}, st2_selected_mask};
  assign lreq_wdata_o = flush_go ? {{(NK_BLOCK_W - NK_WORD_W) {1'b0}}, carry_q}
                                 : {{(NK_BLOCK_W - WIN_W) {1'b0}}, st2_selected};

  // ---------------------------------------------------------------- remote window
  assign remote_valid_o = st2_valid_q && !st2_local;
  assign remote_last_o = st2_last_q;
  assign remote_word_o = st2_word_q;
  assign remote_data_o = st2_window_q;
  assign remote_mask_o = st2_mask_q;

  assign quiet_o = !st1_valid_q && !st2_valid_q && !flush_q;

  always @(*) begin
    flushed_o = 2'b00;
    if (flush_go) begin
      flushed_o[flush_slot_q] = 1'b1;
    end
    if (st2_remote_go && st2_last_q) begin
      flushed_o[st2_slot_q] = 1'b1;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st1_valid_q  <= 1'b0;
      st2_valid_q  <= 1'b0;
      carry_q      <= {NK_WORD_W{1'b0}};
      carry_mask_q <= {NK_WORD_BYTES{1'b0}};
      flush_q      <= 1'b0;
    end else begin
      if (st1_free) begin
        st1_valid_q <= group_valid_i;
      end
      if (st2_free) begin
        st2_valid_q <= st1_valid_q && !st1_strided;
      end

      // The carried word is ORed into the next group, so it starts and is
      // left at zero outside a local store.
      if (st2_lreq_go) begin
        carry_q      <= st2_merged[WIN_W-1-:NK_WORD_W];
        carry_mask_q <= st2_merged_mask[WIN_BYTES-1-:NK_WORD_BYTES];
        if (st2_last_q) begin
          flush_q <= 1'b1;
        end
      end
      if (flush_go) begin
        flush_q      <= 1'b0;
        carry_q      <= {NK_WORD_W{1'b0}};
        carry_mask_q <= {NK_WORD_BYTES{1'b0}};
      end
    end
  end

  // Both stages load through clock gates, so neither needs a hold path.
  wire clk_st1;
  wire clk_st2;

  nk_clk_gate u_st1_gate (
      .clk_i(clk_i),
      .en_i (st1_take),
      .clk_o(clk_st1)
  );

  nk_clk_gate u_st2_gate (
      .clk_i(clk_i),
      .en_i (st2_free && st1_valid_q),
      .clk_o(clk_st2)
  );

  always @(posedge clk_st1) begin
    st1_slot_q  <= group_slot_i;
    st1_index_q <= group_index_i;
    st1_en_q    <= group_en_i;
    st1_addr_q  <= group_addr_i;
    st1_data_q  <= group_data_i;
  end

  always @(posedge clk_st2) begin
    st2_slot_q   <= st1_slot_q;
    st2_last_q   <= st1_last;
    st2_word_q   <= st1_addr_q[NK_PADDR_W-1:NK_BANK_LSB];
    st2_window_q <= st1_window;
    st2_mask_q   <= st1_window_mask;
  end

  always @(posedge clk_i) begin
    if (st2_lreq_go) begin
      flush_slot_q <= st2_slot_q;
      flush_word_q <= st2_word_q + 37'd4;
    end
  end

endmodule

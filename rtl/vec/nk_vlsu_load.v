// ============================================================================
// nk_vlsu_load.v : load response pipeline and lane write FIFO
// ============================================================================

module nk_vlsu_load (
    clk_i,
    rst_ni,
    local_i,
    local_slot_i,
    local_group_i,
    local_en_i,
    local_offset_i,
    local_shift_i,
    remote_i,
    remote_slot_i,
    remote_group_i,
    remote_en_i,
    remote_shift_i,
    remote_data_i,
    elem_i,
    elem_slot_i,
    elem_group_i,
    elem_en_i,
    elem_data_i,
    vlrsp_valid_i,
    vlrsp_data_i,
    layouts_i,
    vregs_i,
    stage1_valid_o,
    pending_o,
    ls_wr_valid_o,
    ls_wr_ready_i,
    ls_wr_addr_o,
    ls_wr_data_o,
    ls_wr_be_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_vec.vh"

  localparam GROUP_BYTES = NK_GROUP_W / 8;
  localparam GROUPS_W = 5;
  localparam WIN_WORDS = 5;
  localparam WIN_W = WIN_WORDS * NK_WORD_W;
  localparam FIFO_DEPTH = 6;
  localparam FIFO_W = 3;
  localparam [FIFO_W-1:0] FIFO_LAST = FIFO_DEPTH - 1;

  input wire clk_i;
  input wire rst_ni;
  input wire local_i;
  input wire local_slot_i;
  input wire [GROUPS_W-1:0] local_group_i;
  input wire [GROUP_BYTES-1:0] local_en_i;
  input wire [2:0] local_offset_i;
  input wire [2:0] local_shift_i;
  input wire remote_i;
  input wire remote_slot_i;
  input wire [GROUPS_W-1:0] remote_group_i;
  input wire [GROUP_BYTES-1:0] remote_en_i;
  input wire [2:0] remote_shift_i;
  input wire [WIN_W-1:0] remote_data_i;
  input wire elem_i;
  input wire elem_slot_i;
  input wire [GROUPS_W-1:0] elem_group_i;
  input wire [GROUP_BYTES-1:0] elem_en_i;
  input wire [NK_GROUP_W-1:0] elem_data_i;
  input wire vlrsp_valid_i;
  input wire [NK_BLOCK_W-1:0] vlrsp_data_i;
  input wire [2*8*3-1:0] layouts_i;
  input wire [2*5-1:0] vregs_i;
  output wire stage1_valid_o;
  output wire [FIFO_W:0] pending_o;
  output wire ls_wr_valid_o;
  input wire ls_wr_ready_i;
  output wire [NK_VRF_ADDR_W-1:0] ls_wr_addr_o;
  output wire [NK_GROUP_W-1:0] ls_wr_data_o;
  output wire [GROUP_BYTES-1:0] ls_wr_be_o;

  // ==========================================================================
  // Response stages
  // ==========================================================================

  // A local group reaches stage 2 with its read data, two cycles after its
  // handshake; a remote or strided group carries its window from the start.
  reg rsp1_valid_q;
  reg rsp1_full_q;
  reg rsp1_slot_q;
  reg [GROUPS_W-1:0] rsp1_group_q;
  reg [GROUP_BYTES-1:0] rsp1_en_q;
  reg [2:0] rsp1_offset_q;
  reg [2:0] rsp1_shift_q;
  reg [WIN_W-1:0] rsp1_window_q;
  reg rsp2_valid_q;
  reg rsp2_full_q;
  reg rsp2_slot_q;
  reg [GROUPS_W-1:0] rsp2_group_q;
  reg [GROUP_BYTES-1:0] rsp2_en_q;
  reg [2:0] rsp2_offset_q;
  reg [2:0] rsp2_shift_q;
  reg [WIN_W-1:0] rsp2_window_q;
  reg [NK_WORD_W-1:0] carry_q;

  // Lane write FIFO. Six entries keep a group a cycle moving: one being
  // written to the lanes, three in flight behind it and room for the next.
  wire [NK_VRF_ADDR_W-1:0] fifo_addr[0:FIFO_DEPTH-1];
  wire [NK_GROUP_W-1:0] fifo_data[0:FIFO_DEPTH-1];
  wire [GROUP_BYTES-1:0] fifo_be[0:FIFO_DEPTH-1];
  reg [FIFO_W-1:0] fifo_rd_q;
  reg [FIFO_W-1:0] fifo_wr_q;
  reg [FIFO_W:0] fifo_count_q;

  assign stage1_valid_o = rsp1_valid_q;
  assign pending_o = fifo_count_q + {{FIFO_W{1'b0}}, rsp1_valid_q} + {{FIFO_W{1'b0}}, rsp2_valid_q};

  // ==========================================================================
  // Window and lane layout
  // ==========================================================================

  // The window is the group's five words from the first word of its group
  // address. A local response fills it from word rsp2_offset_q on, below
  // which the carried word of the previous group sits.
  reg [2:0] position;
  reg [WIN_W-1:0] window;
  reg [NK_GROUP_W-1:0] group_mem;

  always @(*) begin : load_window
    integer k;

    for (k = 0; k < WIN_WORDS; k = k + 1) begin
      position = k[2:0] - rsp2_offset_q;
      if (rsp2_full_q) begin
        window[k*NK_WORD_W+:NK_WORD_W] = rsp2_window_q[k*NK_WORD_W+:NK_WORD_W];
      end else if (k[2:0] < rsp2_offset_q) begin
        window[k*NK_WORD_W+:NK_WORD_W] = carry_q;
      end else begin
        window[k*NK_WORD_W+:NK_WORD_W] = vlrsp_data_i[position*NK_WORD_W+:NK_WORD_W]
                                       & {NK_WORD_W{vlrsp_valid_i}};
      end
    end
    group_mem = window[{3'd0, rsp2_shift_q, 3'd0}+:NK_GROUP_W];
  end

  wire [NK_GROUP_W-1:0] group_lane;
  wire [GROUP_BYTES-1:0] group_lane_be;
  wire [8*3-1:0] slot_layouts = layouts_i[rsp2_slot_q*8*3+:8*3];

  nk_vlsu_pack u_pack (
      .layout_i(slot_layouts[3*rsp2_group_q[3:1]+:3]),
      .mem_i   (group_mem),
      .be_i    (rsp2_en_q),
      .lane_o  (group_lane),
      .be_o    (group_lane_be)
  );

  assign ls_wr_valid_o = fifo_count_q != 0;
  assign ls_wr_addr_o  = fifo_addr[fifo_rd_q];
  assign ls_wr_data_o  = fifo_data[fifo_rd_q];
  assign ls_wr_be_o    = fifo_be[fifo_rd_q];

  wire ls_wr_take = ls_wr_valid_o && ls_wr_ready_i;

  // ==========================================================================
  // State
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp1_valid_q <= 1'b0;
      rsp1_full_q  <= 1'b0;
      rsp2_valid_q <= 1'b0;
      rsp2_full_q  <= 1'b0;
      fifo_rd_q    <= {FIFO_W{1'b0}};
      fifo_wr_q    <= {FIFO_W{1'b0}};
      fifo_count_q <= {(FIFO_W + 1) {1'b0}};
    end else begin
      rsp1_valid_q <= local_i || remote_i;
      rsp1_full_q  <= remote_i;
      rsp2_valid_q <= rsp1_valid_q || elem_i;
      rsp2_full_q  <= rsp1_full_q || elem_i;
      if (rsp2_valid_q) begin
        fifo_wr_q <= (fifo_wr_q == FIFO_LAST) ? {FIFO_W{1'b0}} : fifo_wr_q + 1'b1;
      end
      if (ls_wr_take) begin
        fifo_rd_q <= (fifo_rd_q == FIFO_LAST) ? {FIFO_W{1'b0}} : fifo_rd_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + {{FIFO_W{1'b0}}, rsp2_valid_q} - {{FIFO_W{1'b0}}, ls_wr_take};
    end
  end

  always @(posedge clk_i) begin
    rsp1_slot_q   <= remote_i ? remote_slot_i : local_slot_i;
    rsp1_group_q  <= remote_i ? remote_group_i : local_group_i;
    rsp1_en_q     <= remote_i ? remote_en_i : local_en_i;
    rsp1_offset_q <= remote_i ? 3'd0 : local_offset_i;
    rsp1_shift_q  <= remote_i ? remote_shift_i : local_shift_i;
    rsp1_window_q <= remote_data_i;
    rsp2_slot_q   <= elem_i ? elem_slot_i : rsp1_slot_q;
    rsp2_group_q  <= elem_i ? elem_group_i : rsp1_group_q;
    rsp2_en_q     <= elem_i ? elem_en_i : rsp1_en_q;
    rsp2_offset_q <= elem_i ? 3'd0 : rsp1_offset_q;
    rsp2_shift_q  <= elem_i ? 3'd0 : rsp1_shift_q;
    rsp2_window_q <= elem_i ? {{(WIN_W - NK_GROUP_W) {1'b0}}, elem_data_i} : rsp1_window_q;
    if (rsp2_valid_q) begin
      carry_q <= window[WIN_W-1-:NK_WORD_W];
    end
  end

  // FIFO entries, one clock gate each
  wire [NK_VRF_ADDR_W-1:0] fifo_addr_d = {vregs_i[rsp2_slot_q*5+:5], 1'b0} + {1'b0, rsp2_group_q};

  genvar entry;
  generate
    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin : g_fifo
      localparam [FIFO_W-1:0] ENTRY_ID = entry;
      wire clk_entry;
      reg [NK_VRF_ADDR_W-1:0] addr_q;
      reg [NK_GROUP_W-1:0] data_q;
      reg [GROUP_BYTES-1:0] be_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (rsp2_valid_q && (fifo_wr_q == ENTRY_ID)),
          .clk_o(clk_entry)
      );

      always @(posedge clk_entry) begin
        addr_q <= fifo_addr_d;
        data_q <= group_lane;
        be_q   <= group_lane_be;
      end

      assign fifo_addr[entry] = addr_q;
      assign fifo_data[entry] = data_q;
      assign fifo_be[entry]   = be_q;
    end
  endgenerate

endmodule

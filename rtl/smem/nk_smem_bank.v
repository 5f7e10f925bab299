// ============================================================================
// nk_smem_bank.v : one tile memory bank pipeline with reservations
// ============================================================================

module nk_smem_bank (
    clk_i,
    rst_ni,
    g_valid_i,
    g_row_i,
    g_op_i,
    g_mask_i,
    g_wdata_i,
    g_hart_i,
    g_is_hart_i,
    g_src_i,
    busy_o,
    hold_valid_o,
    hold_row_o,
    amo_o,
    amo_op_o,
    amo_mask_o,
    amo_old_o,
    amo_arg_o,
    amo_result_i,
    rsp_word_o,
    trc_valid_o,
    trc_op_o,
    trc_row_o,
    trc_hart_o,
    trc_is_hart_o,
    trc_src_o,
    trc_rdata_o,
    trc_wmask_o,
    trc_wdata_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire g_valid_i;
  input wire [NK_ROW_W-1:0] g_row_i;
  input wire [NK_OP_W-1:0] g_op_i;
  input wire [NK_WORD_BYTES-1:0] g_mask_i;
  input wire [NK_WORD_W-1:0] g_wdata_i;
  input wire [NK_HART_W-1:0] g_hart_i;
  input wire g_is_hart_i;
  input wire [NK_SRC_W-1:0] g_src_i;
  output wire busy_o;
  output wire hold_valid_o;
  output wire [NK_ROW_W-1:0] hold_row_o;
  output wire amo_o;
  output wire [NK_OP_W-1:0] amo_op_o;
  output wire [NK_WORD_BYTES-1:0] amo_mask_o;
  output wire [NK_WORD_W-1:0] amo_old_o;
  output wire [NK_WORD_W-1:0] amo_arg_o;
  input wire [NK_WORD_W-1:0] amo_result_i;
  output wire [NK_WORD_W-1:0] rsp_word_o;
  output wire trc_valid_o;
  output wire [NK_OP_W-1:0] trc_op_o;
  output wire [NK_ROW_W-1:0] trc_row_o;
  output wire [NK_HART_W-1:0] trc_hart_o;
  output wire trc_is_hart_o;
  output wire [NK_SRC_W-1:0] trc_src_o;
  output wire [NK_WORD_W-1:0] trc_rdata_o;
  output wire [NK_WORD_BYTES-1:0] trc_wmask_o;
  output wire [NK_WORD_W-1:0] trc_wdata_o;

  localparam [NK_WORD_BYTES-1:0] FULL_MASK = {NK_WORD_BYTES{1'b1}};

  // ---------------------------------------------------------------- grant stage
  wire g_is_amo = (g_op_i >= NK_OP_AMOSWAP) && (g_op_i <= NK_OP_AMOMAXU);
  wire g_whole = (g_op_i == NK_OP_WRITE) && (g_mask_i == FULL_MASK);
  wire g_rmw = ((g_op_i == NK_OP_WRITE) && (g_mask_i != FULL_MASK))
             || (g_op_i == NK_OP_SC) || g_is_amo;

  reg m_valid_q;
  reg m_whole_q;
  reg m_rmw_q;
  reg [NK_ROW_W-1:0] m_row_q;
  reg [NK_OP_W-1:0] m_op_q;
  reg [NK_WORD_BYTES-1:0] m_mask_q;
  reg [NK_WORD_W-1:0] m_wdata_q;
  reg [NK_HART_W-1:0] m_hart_q;
  reg m_is_hart_q;
  reg [NK_SRC_W-1:0] m_src_q;

  reg w_valid_q;
  reg w_we_q;
  reg [NK_ROW_W-1:0] w_row_q;
  reg [NK_OP_W-1:0] w_op_q;
  reg [NK_HART_W-1:0] w_hart_q;
  reg w_is_hart_q;
  reg [NK_SRC_W-1:0] w_src_q;
  reg [NK_WORD_W-1:0] w_rdata_q;
  reg [NK_WORD_W-1:0] w_wdata_q;
  reg [NK_WORD_BYTES-1:0] w_wmask_q;
  reg w_returns_old_q;
  reg w_is_sc_q;
  reg w_sc_fail_q;

  // ---------------------------------------------------------------- RAM
  // The write back of a read-modify-write owns the port; the arbiter sees
  // busy_o and grants nothing to this bank in that cycle.
  wire ram_en = g_valid_i || w_we_q;
  wire ram_we = w_we_q || (g_valid_i && g_whole);
  wire [NK_ROW_W-1:0] ram_addr = w_we_q ? w_row_q : g_row_i;
  wire [NK_WORD_W-1:0] ram_wdata = w_we_q ? w_wdata_q : g_wdata_i;
  wire [NK_WORD_W-1:0] ram_rdata;

  nk_ram_sp #(
      .DEPTH(NK_ROWS),
      .WIDTH(NK_WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Stage registers load in every cycle and are read only with their valid
  // bit, so they need no enable.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q   <= 1'b0;
      m_whole_q   <= 1'b0;
      m_rmw_q     <= 1'b0;
      m_row_q     <= {NK_ROW_W{1'b0}};
      m_op_q      <= NK_OP_READ;
      m_mask_q    <= {NK_WORD_BYTES{1'b0}};
      m_wdata_q   <= {NK_WORD_W{1'b0}};
      m_hart_q    <= {NK_HART_W{1'b0}};
      m_is_hart_q <= 1'b0;
      m_src_q     <= {NK_SRC_W{1'b0}};
    end else begin
      m_valid_q   <= g_valid_i;
      m_whole_q   <= g_whole;
      m_rmw_q     <= g_rmw;
      m_row_q     <= g_row_i;
      m_op_q      <= g_op_i;
      m_mask_q    <= g_mask_i;
      m_wdata_q   <= g_wdata_i;
      m_hart_q    <= g_hart_i;
      m_is_hart_q <= g_is_hart_i;
      m_src_q     <= g_src_i;
    end
  end

  // ---------------------------------------------------------------- modify stage
  wire [NK_WORD_W-1:0] m_old = m_whole_q ? {NK_WORD_W{1'b0}} : ram_rdata;
  wire m_is_amo = (m_op_q >= NK_OP_AMOSWAP) && (m_op_q <= NK_OP_AMOMAXU);

  // AMO arithmetic is done in the shared unit. An SC or a write takes its
  // data as it came, in byte lanes.
  assign amo_o      = m_valid_q && m_is_amo;
  assign amo_op_o   = m_op_q;
  assign amo_mask_o = m_mask_q;
  assign amo_old_o  = m_old;
  assign amo_arg_o  = m_wdata_q;

  wire [NK_WORD_W-1:0] m_lanes = m_is_amo ? amo_result_i : m_wdata_q;

  // Byte merge
  reg  [NK_WORD_W-1:0] m_merged;
  always @* begin : byte_merge
    integer byte_index;
    for (byte_index = 0; byte_index < NK_WORD_BYTES; byte_index = byte_index + 1) begin
      m_merged[8*byte_index+:8] = m_mask_q[byte_index] ? m_lanes[8*byte_index+:8]
                                                      : m_old[8*byte_index+:8];
    end
  end

  // ---------------------------------------------------------------- reservations
  reg [NK_HARTS-1:0] res_valid_q;
  reg [NK_ROW_W-1:0] res_row_q   [0:NK_HARTS-1];
  reg [NK_HARTS-1:0] res_match;

  always @* begin : reservation_match
    integer hart_index;
    for (hart_index = 0; hart_index < NK_HARTS; hart_index = hart_index + 1) begin
      res_match[hart_index] = res_valid_q[hart_index] && (res_row_q[hart_index] == m_row_q);
    end
  end

  wire m_is_sc = (m_op_q == NK_OP_SC);
  wire m_sc_ok = m_is_sc && m_is_hart_q && res_match[m_hart_q];
  wire m_write = m_valid_q && (m_whole_q || (m_rmw_q && !(m_is_sc && !m_sc_ok)));

  always @(posedge clk_i or negedge rst_ni) begin : reservation_state
    integer hart_index;
    if (!rst_ni) begin
      res_valid_q <= {NK_HARTS{1'b0}};
      for (hart_index = 0; hart_index < NK_HARTS; hart_index = hart_index + 1) begin
        res_row_q[hart_index] <= {NK_ROW_W{1'b0}};
      end
    end else if (m_valid_q) begin
      if (m_write) begin
        res_valid_q <= res_valid_q & ~res_match;
      end
      if (m_is_sc && m_is_hart_q) begin
        res_valid_q[m_hart_q] <= 1'b0;
      end
      if ((m_op_q == NK_OP_LR) && m_is_hart_q) begin
        res_valid_q[m_hart_q] <= 1'b1;
        res_row_q[m_hart_q]   <= m_row_q;
      end
    end
  end

  // ---------------------------------------------------------------- write back stage
  wire m_returns_old = (m_op_q != NK_OP_WRITE) && !m_is_sc;
  wire [NK_WORD_W-1:0] m_new = m_whole_q ? m_wdata_q : m_write ? m_merged : m_old;
  wire [NK_WORD_BYTES-1:0] m_wmask = m_write ? m_mask_q : {NK_WORD_BYTES{1'b0}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q       <= 1'b0;
      w_we_q          <= 1'b0;
      w_row_q         <= {NK_ROW_W{1'b0}};
      w_op_q          <= NK_OP_READ;
      w_hart_q        <= {NK_HART_W{1'b0}};
      w_is_hart_q     <= 1'b0;
      w_src_q         <= {NK_SRC_W{1'b0}};
      w_rdata_q       <= {NK_WORD_W{1'b0}};
      w_wdata_q       <= {NK_WORD_W{1'b0}};
      w_wmask_q       <= {NK_WORD_BYTES{1'b0}};
      w_returns_old_q <= 1'b0;
      w_is_sc_q       <= 1'b0;
      w_sc_fail_q     <= 1'b0;
    end else begin
      w_valid_q       <= m_valid_q;
      w_we_q          <= m_write && m_rmw_q;
      w_row_q         <= m_row_q;
      w_op_q          <= m_op_q;
      w_hart_q        <= m_is_hart_q ? m_hart_q : {NK_HART_W{1'b0}};
      w_is_hart_q     <= m_is_hart_q;
      w_src_q         <= m_src_q;
      w_rdata_q       <= m_old;
      w_wdata_q       <= m_new;
      w_wmask_q       <= m_wmask;
      w_returns_old_q <= m_returns_old;
      w_is_sc_q       <= m_is_sc;
      w_sc_fail_q     <= !m_sc_ok;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign busy_o = w_we_q;
  assign hold_valid_o = m_valid_q && m_rmw_q;
  assign hold_row_o = m_row_q;
  // The response is the old word kept for the trace, an SC result or zero.
  assign rsp_word_o    = w_is_sc_q ? {{(NK_WORD_W - 1) {1'b0}}, w_sc_fail_q} :
                         w_returns_old_q ? w_rdata_q : {NK_WORD_W{1'b0}};

  assign trc_valid_o = w_valid_q;
  assign trc_op_o = w_op_q;
  assign trc_row_o = w_row_q;
  assign trc_hart_o = w_hart_q;
  assign trc_is_hart_o = w_is_hart_q;
  assign trc_src_o = w_src_q;
  assign trc_rdata_o = w_rdata_q;
  assign trc_wmask_o = w_wmask_q;
  assign trc_wdata_o = w_wdata_q;

endmodule

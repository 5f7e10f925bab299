// ============================================================================
// nk_axi_chan.v : AXI4 address and write data channels
// ============================================================================

module nk_axi_chan (
    clk_i,
    rst_ni,
    iss_axi_i,
    iss_write_i,
    iss_long_i,
    iss_fetch_i,
    iss_id_i,
    iss_addr_i,
    iss_mask_i,
    iss_data_i,
    ar_ready_o,
    aw_ready_o,
    wq_ready_o,
    m_axi_awid_o,
    m_axi_awaddr_o,
    m_axi_awlen_o,
    m_axi_awsize_o,
    m_axi_awburst_o,
    m_axi_awlock_o,
    m_axi_awcache_o,
    m_axi_awprot_o,
    m_axi_awqos_o,
    m_axi_awvalid_o,
    m_axi_awready_i,
    m_axi_wdata_o,
    m_axi_wstrb_o,
    m_axi_wlast_o,
    m_axi_wvalid_o,
    m_axi_wready_i,
    m_axi_arid_o,
    m_axi_araddr_o,
    m_axi_arlen_o,
    m_axi_arsize_o,
    m_axi_arburst_o,
    m_axi_arlock_o,
    m_axi_arcache_o,
    m_axi_arprot_o,
    m_axi_arqos_o,
    m_axi_arvalid_o,
    m_axi_arready_i
);

  `include "nk_addr.vh"


  localparam ID_W = 6;
  localparam BEAT_W = 256;
  localparam STRB_W = 32;
  localparam BLK_W = NK_PADDR_W - NK_BLOCK_LSB;

  // ---------------------------------------------------------------- AXI constants
  localparam [2:0] AXI_SIZE_32B = 3'd5;
  localparam [1:0] AXI_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;

  // ---------------------------------------------------------------- channel entries
  localparam AR_W = ID_W + NK_PADDR_W + 2;
  localparam AW_W = ID_W + NK_PADDR_W + 1;

  // Write data entry: the first beat with its strobes, the second beat of
  // a 64-byte burst with its strobes, and whether there is a second beat
  localparam WQ_W = 2 * (BEAT_W + STRB_W) + 1;

  input wire clk_i;
  input wire rst_ni;
  input wire iss_axi_i;
  input wire iss_write_i;
  input wire iss_long_i;
  input wire iss_fetch_i;
  input wire [ID_W-1:0] iss_id_i;
  input wire [NK_PADDR_W-1:0] iss_addr_i;
  input wire [NK_BLOCK_BYTES-1:0] iss_mask_i;
  input wire [NK_BLOCK_W-1:0] iss_data_i;
  output wire ar_ready_o;
  output wire aw_ready_o;
  output wire wq_ready_o;
  output wire [ID_W-1:0] m_axi_awid_o;
  output wire [NK_PADDR_W-1:0] m_axi_awaddr_o;
  output wire [7:0] m_axi_awlen_o;
  output wire [2:0] m_axi_awsize_o;
  output wire [1:0] m_axi_awburst_o;
  output wire m_axi_awlock_o;
  output wire [3:0] m_axi_awcache_o;
  output wire [2:0] m_axi_awprot_o;
  output wire [3:0] m_axi_awqos_o;
  output wire m_axi_awvalid_o;
  input wire m_axi_awready_i;
  output wire [BEAT_W-1:0] m_axi_wdata_o;
  output wire [STRB_W-1:0] m_axi_wstrb_o;
  output wire m_axi_wlast_o;
  output wire m_axi_wvalid_o;
  input wire m_axi_wready_i;
  output wire [ID_W-1:0] m_axi_arid_o;
  output wire [NK_PADDR_W-1:0] m_axi_araddr_o;
  output wire [7:0] m_axi_arlen_o;
  output wire [2:0] m_axi_arsize_o;
  output wire [1:0] m_axi_arburst_o;
  output wire m_axi_arlock_o;
  output wire [3:0] m_axi_arcache_o;
  output wire [2:0] m_axi_arprot_o;
  output wire [3:0] m_axi_arqos_o;
  output wire m_axi_arvalid_o;
  input wire m_axi_arready_i;

  // ==========================================================================
  // Burst shape
  // ==========================================================================

  // One beat at the 32-byte aligned address, or two at the 64-byte one.
  wire [     BLK_W-1:0] block;
  wire [NK_PADDR_W-1:0] axi_addr;
  wire                  unused_offset;

  assign unused_offset = ^iss_addr_i[4:0];
  assign block         = iss_addr_i[NK_PADDR_W-1:NK_BLOCK_LSB];
  assign axi_addr      = iss_long_i ? {block, 6'd0} : {iss_addr_i[NK_PADDR_W-1:5], 5'd0};

  // ==========================================================================
  // Address channels
  // ==========================================================================

  wire [AR_W-1:0] ar_out;
  wire [AW_W-1:0] aw_out;

  nk_axi_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (iss_axi_i && !iss_write_i),
      .in_ready_o (ar_ready_o),
      .in_data_i  ({iss_fetch_i, iss_long_i, iss_id_i, axi_addr}),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_out)
  );

  nk_axi_skid #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (iss_axi_i && iss_write_i),
      .in_ready_o (aw_ready_o),
      .in_data_i  ({iss_long_i, iss_id_i, axi_addr}),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out)
  );

  assign m_axi_araddr_o  = ar_out[NK_PADDR_W-1:0];
  assign m_axi_arid_o    = ar_out[NK_PADDR_W+:ID_W];
  assign m_axi_arlen_o   = {7'd0, ar_out[NK_PADDR_W+ID_W]};
  assign m_axi_arprot_o  = {ar_out[NK_PADDR_W+ID_W+1], 2'b10};
  assign m_axi_arsize_o  = AXI_SIZE_32B;
  assign m_axi_arburst_o = AXI_INCR;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = AXI_CACHE;
  assign m_axi_arqos_o   = 4'd0;

  assign m_axi_awaddr_o  = aw_out[NK_PADDR_W-1:0];
  assign m_axi_awid_o    = aw_out[NK_PADDR_W+:ID_W];
  assign m_axi_awlen_o   = {7'd0, aw_out[NK_PADDR_W+ID_W]};
  assign m_axi_awprot_o  = 3'b010;
  assign m_axi_awsize_o  = AXI_SIZE_32B;
  assign m_axi_awburst_o = AXI_INCR;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = AXI_CACHE;
  assign m_axi_awqos_o   = 4'd0;

  // ==========================================================================
  // Write data
  // ==========================================================================

  wire [NK_BLOCK_W-1:0] data;
  wire                  low_half;
  wire [    BEAT_W-1:0] beat0;
  wire [    STRB_W-1:0] strb0;
  wire [      WQ_W-1:0] wq_out;
  wire                  wq_valid;
  wire                  wq_pop;

  assign data     = iss_data_i;
  assign low_half = iss_long_i || !iss_addr_i[5];
  assign beat0    = low_half ? data[BEAT_W-1:0] : data[NK_BLOCK_W-1:BEAT_W];
  assign strb0    = low_half ? iss_mask_i[STRB_W-1:0] : iss_mask_i[NK_BLOCK_BYTES-1:STRB_W];

  nk_axi_skid #(
      .WIDTH(WQ_W)
  ) u_wq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(iss_axi_i && iss_write_i),
      .in_ready_o(wq_ready_o),
      .in_data_i({
        iss_long_i, iss_mask_i[NK_BLOCK_BYTES-1:STRB_W], data[NK_BLOCK_W-1:BEAT_W], strb0, beat0
      }),
      .out_valid_o(wq_valid),
      .out_ready_i(wq_pop),
      .out_data_o(wq_out)
  );

  reg               w_valid_q;
  reg               w_beat_q;
  reg               w_last_q;
  reg  [BEAT_W-1:0] w_data_q;
  reg  [STRB_W-1:0] w_strb_q;
  wire              w_free;
  wire              w_two;

  assign w_free = !w_valid_q || m_axi_wready_i;
  assign w_two  = wq_out[WQ_W-1];
  assign wq_pop = w_free && wq_valid && (!w_two || w_beat_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= wq_valid;
      if (wq_valid) begin
        w_last_q <= !w_two || w_beat_q;
        w_beat_q <= w_two && !w_beat_q;
      end
    end
  end

  wire clk_beat;

  nk_clk_gate u_beat_gate (
      .clk_i(clk_i),
      .en_i (w_free && wq_valid),
      .clk_o(clk_beat)
  );

  always @(posedge clk_beat) begin
    w_data_q <= w_beat_q ? wq_out[2*BEAT_W+STRB_W-1:BEAT_W+STRB_W] : wq_out[BEAT_W-1:0];
    w_strb_q <= w_beat_q ? wq_out[2*(BEAT_W+STRB_W)-1:2*BEAT_W+STRB_W] :
                           wq_out[BEAT_W+STRB_W-1:BEAT_W];
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;

endmodule

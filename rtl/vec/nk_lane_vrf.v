// ============================================================================
// nk_lane_vrf.v : banked VRF slice with port arbitration
// ============================================================================

module nk_lane_vrf (
    clk_i,
    rst_ni,
    rreq_i,
    raddr_i,
    rgnt_o,
    rdata_o,
    wreq_i,
    waddr_i,
    wdata_i,
    wgnt_o,
    v0_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  parameter READERS = 4;
  parameter WRITERS = 2;
  parameter [WRITERS-1:0] WRITE_FIRST = {WRITERS{1'b0}};

  localparam AW = NK_LN_ADDR_W;
  localparam ROW_W = AW - 3;
  localparam ROWS = NK_VRF_WORDS / NK_VRF_BANKS;
  localparam SCRATCH_BANKS = NK_LN_VRF_WORDS - NK_VRF_WORDS;

  input wire clk_i;
  input wire rst_ni;
  input wire [READERS-1:0] rreq_i;
  input wire [READERS*AW-1:0] raddr_i;
  output wire [READERS-1:0] rgnt_o;
  output wire [NK_VRF_BANKS*NK_LANE_W-1:0] rdata_o;
  input wire [WRITERS-1:0] wreq_i;
  input wire [WRITERS*AW-1:0] waddr_i;
  input wire [WRITERS*NK_LANE_W-1:0] wdata_i;
  output wire [WRITERS-1:0] wgnt_o;
  output wire [NK_LN_MASK_BITS-1:0] v0_o;

  wire [READERS-1:0] rgnt_bank[0:NK_VRF_BANKS-1];
  wire [WRITERS-1:0] wgnt_bank[0:NK_VRF_BANKS-1];
  wire [NK_VRF_BANKS*READERS-1:0] rgnt_flat;
  wire [NK_VRF_BANKS*WRITERS-1:0] wgnt_flat;
  wire [NK_VRF_BANKS-1:0] bank_we;
  wire [NK_VRF_BANKS*NK_LANE_W-1:0] bank_wdata;
  wire [NK_VRF_BANKS*ROW_W-1:0] bank_wrow;

  genvar bank;
  genvar port;

  generate
    for (bank = 0; bank < NK_VRF_BANKS; bank = bank + 1) begin : g_bank
      wire    [  READERS-1:0] rreq_bank;
      wire    [  WRITERS-1:0] wreq_bank;
      wire    [  WRITERS-1:0] wreq_first;
      reg     [    ROW_W-1:0] rrow;
      reg     [    ROW_W-1:0] wrow;
      reg     [NK_LANE_W-1:0] wdata;
      integer                 idx;

      // the scratch words sit one row above the registers in banks 0 and 1
      localparam BANK_ROWS = (bank < SCRATCH_BANKS) ? ROWS + 1 : ROWS;
      localparam BANK_ROW_W = $clog2(BANK_ROWS);

      // ---------------------------------------------------------------- requests to this bank
      for (port = 0; port < READERS; port = port + 1) begin : g_rreq
        assign rreq_bank[port] = rreq_i[port] && (raddr_i[port*AW+:3] == bank);
      end
      for (port = 0; port < WRITERS; port = port + 1) begin : g_wreq
        assign wreq_bank[port] = wreq_i[port] && (waddr_i[port*AW+:3] == bank);
      end

      nk_lane_arb #(
          .N(READERS)
      ) u_rarb (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .req_i (rreq_bank),
          .gnt_o (rgnt_bank[bank])
      );

      // Writers in WRITE_FIRST take a bank ahead of the others, which wait in
      // their queues. A writer that never waits keeps its unit's credit loop
      // free of bank conflicts.
      assign wreq_first = wreq_bank & WRITE_FIRST;

      nk_lane_arb #(
          .N(WRITERS)
      ) u_warb (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .req_i ((|wreq_first) ? wreq_first : wreq_bank),
          .gnt_o (wgnt_bank[bank])
      );

      // ---------------------------------------------------------------- granted address and data
      always @* begin
        rrow  = {ROW_W{1'b0}};
        wrow  = {ROW_W{1'b0}};
        wdata = {NK_LANE_W{1'b0}};
        for (idx = 0; idx < READERS; idx = idx + 1) begin
          if (rgnt_bank[bank][idx]) begin
            rrow = rrow | raddr_i[idx*AW+3+:ROW_W];
          end
        end
        for (idx = 0; idx < WRITERS; idx = idx + 1) begin
          if (wgnt_bank[bank][idx]) begin
            wrow  = wrow | waddr_i[idx*AW+3+:ROW_W];
            wdata = wdata | wdata_i[idx*NK_LANE_W+:NK_LANE_W];
          end
        end
      end

      assign rgnt_flat[bank*READERS+:READERS]      = rgnt_bank[bank];
      assign wgnt_flat[bank*WRITERS+:WRITERS]      = wgnt_bank[bank];
      assign bank_we[bank]                         = |wgnt_bank[bank];
      assign bank_wdata[bank*NK_LANE_W+:NK_LANE_W] = wdata;
      assign bank_wrow[bank*ROW_W+:ROW_W]          = wrow;

      nk_ram_1r1w #(
          .DEPTH(BANK_ROWS),
          .WIDTH(NK_LANE_W)
      ) u_bank (
          .clk_i  (clk_i),
          .re_i   (|rgnt_bank[bank]),
          .raddr_i(rrow[BANK_ROW_W-1:0]),
          .rdata_o(rdata_o[bank*NK_LANE_W+:NK_LANE_W]),
          .we_i   (bank_we[bank]),
          .waddr_i(wrow[BANK_ROW_W-1:0]),
          .wdata_i(wdata)
      );

      if (BANK_ROW_W < ROW_W) begin : g_upper
        wire unused_row = ^{rrow[ROW_W-1:BANK_ROW_W], wrow[ROW_W-1:BANK_ROW_W]};
      end
    end
  endgenerate

  // ---------------------------------------------------------------- grants back to the ports
  generate
    for (port = 0; port < READERS; port = port + 1) begin : g_rgnt
      wire [NK_VRF_BANKS-1:0] hit;
      for (bank = 0; bank < NK_VRF_BANKS; bank = bank + 1) begin : g_hit
        assign hit[bank] = rgnt_flat[bank*READERS+port];
      end
      assign rgnt_o[port] = |hit;
    end
    for (port = 0; port < WRITERS; port = port + 1) begin : g_wgnt
      wire [NK_VRF_BANKS-1:0] hit;
      for (bank = 0; bank < NK_VRF_BANKS; bank = bank + 1) begin : g_hit
        assign hit[bank] = wgnt_flat[bank*WRITERS+port];
      end
      assign wgnt_o[port] = |hit;
    end
  endgenerate

  // ---------------------------------------------------------------- copy of v0
  // Words 0 and 1 sit in banks 0 and 1, row 0. The copy holds data, not
  // control, and is kept over reset like the banks themselves.
  reg  [NK_LANE_W-1:0] v0_low_q;
  reg  [NK_LANE_W-1:0] v0_high_q;
  wire                 clk_v0_low;
  wire                 clk_v0_high;

  nk_clk_gate u_v0_low_gate (
      .clk_i(clk_i),
      .en_i (bank_we[0] && (bank_wrow[0+:ROW_W] == {ROW_W{1'b0}})),
      .clk_o(clk_v0_low)
  );

  nk_clk_gate u_v0_high_gate (
      .clk_i(clk_i),
      .en_i (bank_we[1] && (bank_wrow[ROW_W+:ROW_W] == {ROW_W{1'b0}})),
      .clk_o(clk_v0_high)
  );

  always @(posedge clk_v0_low) begin
    v0_low_q <= bank_wdata[63:0];
  end

  always @(posedge clk_v0_high) begin
    v0_high_q <= bank_wdata[127:64];
  end

  assign v0_o = {v0_high_q, v0_low_q};

  wire unused_bits = ^{bank_wdata[NK_VRF_BANKS*NK_LANE_W-1:2*NK_LANE_W],
      bank_wrow[NK_VRF_BANKS*ROW_W-1:2*ROW_W]};

endmodule

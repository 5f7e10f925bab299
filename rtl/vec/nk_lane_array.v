// ============================================================================
// nk_lane_array.v : five lane slices behind the cross-lane network
// ============================================================================

module nk_lane_array (
    clk_i,
    clk_test_i,
    rst_ni,
    tile_id_i,
    vec_busy_i,
    lane_map_i,
    lane_idle_o,
    alu_valid_i,
    alu_ready_o,
    alu_uop_i,
    mac_valid_i,
    mac_ready_o,
    mac_uop_i,
    xl_valid_i,
    xl_ready_o,
    xl_uop_i,
    alu_done_o,
    alu_done_tag_o,
    alu_done_sat_o,
    mac_done_o,
    mac_done_tag_o,
    mac_done_sat_o,
    xl_done_o,
    xl_done_tag_o,
    xl_done_data_o,
    vxsat_o,
    ls_rd_valid_i,
    ls_rd_ready_o,
    ls_rd_addr_i,
    ls_rd_data_valid_o,
    ls_rd_data_ready_i,
    ls_rd_data_o,
    ls_wr_valid_i,
    ls_wr_ready_o,
    ls_wr_addr_i,
    ls_wr_data_i,
    ls_wr_be_i,
    ls_wr_done_o,
    copy_valid_i,
    copy_ready_o,
    copy_from_i,
    copy_to_i,
    copy_done_o,
    tst_valid_i,
    tst_slot_i,
    tst_cmd_i,
    tst_word_i,
    tst_data_i,
    tst_idle_i,
    tst_done_o,
    tst_result_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lhm.vh"

  localparam SLOTS = NK_LANE_SLOTS;
  localparam XR = 3;
  localparam AW = NK_VRF_ADDR_W;
  localparam VA = NK_LN_ADDR_W;
  localparam IW = NK_LANE_IDX_W;

  input wire clk_i;
  input wire clk_test_i;
  input wire rst_ni;
  input wire [NK_LHM_TILE_W-1:0] tile_id_i;
  input wire vec_busy_i;
  input wire [NK_LN_MAP_W-1:0] lane_map_i;
  output wire [SLOTS-1:0] lane_idle_o;
  input wire alu_valid_i;
  output wire alu_ready_o;
  input wire [NK_LN_UOP_W-1:0] alu_uop_i;
  input wire mac_valid_i;
  output wire mac_ready_o;
  input wire [NK_LN_UOP_W-1:0] mac_uop_i;
  input wire xl_valid_i;
  output wire xl_ready_o;
  input wire [NK_XL_UOP_W-1:0] xl_uop_i;
  output wire alu_done_o;
  output wire [NK_LN_TAG_W-1:0] alu_done_tag_o;
  output wire alu_done_sat_o;
  output wire mac_done_o;
  output wire [NK_LN_TAG_W-1:0] mac_done_tag_o;
  output wire mac_done_sat_o;
  output wire xl_done_o;
  output wire [NK_LN_TAG_W-1:0] xl_done_tag_o;
  output wire [63:0] xl_done_data_o;
  output wire vxsat_o;
  input wire ls_rd_valid_i;
  output wire ls_rd_ready_o;
  input wire [AW-1:0] ls_rd_addr_i;
  output wire ls_rd_data_valid_o;
  input wire ls_rd_data_ready_i;
  output wire [NK_GROUP_W-1:0] ls_rd_data_o;
  input wire ls_wr_valid_i;
  output wire ls_wr_ready_o;
  input wire [AW-1:0] ls_wr_addr_i;
  input wire [NK_GROUP_W-1:0] ls_wr_data_i;
  input wire [31:0] ls_wr_be_i;
  output wire ls_wr_done_o;
  input wire copy_valid_i;
  output wire copy_ready_o;
  input wire [IW-1:0] copy_from_i;
  input wire [IW-1:0] copy_to_i;
  output wire copy_done_o;
  input wire tst_valid_i;
  input wire [IW-1:0] tst_slot_i;
  input wire [NK_TST_CMD_W-1:0] tst_cmd_i;
  input wire [NK_TST_WCODE_W-1:0] tst_word_i;
  input wire [NK_LANE_W-1:0] tst_data_i;
  input wire [NK_LN_IDLE_W-1:0] tst_idle_i;
  output reg tst_done_o;
  output reg [NK_TST_RES_W-1:0] tst_result_o;

  wire [             SLOTS*IW-1:0] lane_idx;
  wire [                SLOTS-1:0] alu_valid;
  wire [                SLOTS-1:0] alu_ready;
  wire [          NK_LN_UOP_W-1:0] alu_uop;
  wire [          NK_LN_UOP_W-1:0] mac_uop;
  wire [                   AW-1:0] lsr_addr;
  wire [                   AW-1:0] lsw_addr;
  wire [                SLOTS-1:0] mac_valid;
  wire [                SLOTS-1:0] mac_ready;
  wire [  SLOTS*NK_LN_RANGE_W-1:0] alu_range;
  wire [  SLOTS*NK_LN_RANGE_W-1:0] mac_range;
  wire [                SLOTS-1:0] alu_done;
  wire [                SLOTS-1:0] alu_sat;
  wire [                SLOTS-1:0] mac_done;
  wire [                SLOTS-1:0] mac_sat;
  wire [                SLOTS-1:0] red_valid;
  wire [      SLOTS*NK_LANE_W-1:0] red_data;
  wire [                SLOTS-1:0] red_ready;
  wire [                SLOTS-1:0] lsr_valid;
  wire [                SLOTS-1:0] lsr_ready;
  wire [                SLOTS-1:0] lsr_data_valid;
  wire [      SLOTS*NK_LANE_W-1:0] lsr_data;
  wire [                SLOTS-1:0] lsr_data_ready;
  wire [                SLOTS-1:0] lsw_valid;
  wire [                SLOTS-1:0] lsw_ready;
  wire [      SLOTS*NK_LANE_W-1:0] lsw_data;
  wire [              SLOTS*8-1:0] lsw_be;
  wire [                SLOTS-1:0] lsw_done;
  wire [             SLOTS*XR-1:0] xr_valid;
  wire [             SLOTS*XR-1:0] xr_ready;
  wire [          SLOTS*XR*AW-1:0] xr_addr;
  wire [             SLOTS*XR-1:0] xr_data_valid;
  wire [   SLOTS*XR*NK_LANE_W-1:0] xr_data;
  wire [             SLOTS*XR-1:0] xr_data_ready;
  wire [                SLOTS-1:0] xw_valid;
  wire [                SLOTS-1:0] xw_ready;
  wire [             SLOTS*VA-1:0] xw_addr;
  wire [      SLOTS*NK_LANE_W-1:0] xw_data;
  wire [                SLOTS-1:0] xw_done;
  wire [SLOTS*NK_LN_MASK_BITS-1:0] v0;
  wire                             xl_idle;
  wire [                SLOTS-1:0] pending;

  nk_xlane u_xlane (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lane_map_i           (lane_map_i),
      .alu_valid_i          (alu_valid_i),
      .alu_ready_o          (alu_ready_o),
      .alu_uop_i            (alu_uop_i),
      .mac_valid_i          (mac_valid_i),
      .mac_ready_o          (mac_ready_o),
      .mac_uop_i            (mac_uop_i),
      .xl_valid_i           (xl_valid_i),
      .xl_ready_o           (xl_ready_o),
      .xl_uop_i             (xl_uop_i),
      .alu_done_o           (alu_done_o),
      .alu_done_tag_o       (alu_done_tag_o),
      .alu_done_sat_o       (alu_done_sat_o),
      .mac_done_o           (mac_done_o),
      .mac_done_tag_o       (mac_done_tag_o),
      .mac_done_sat_o       (mac_done_sat_o),
      .xl_done_o            (xl_done_o),
      .xl_done_tag_o        (xl_done_tag_o),
      .xl_done_data_o       (xl_done_data_o),
      .vxsat_o              (vxsat_o),
      .ls_rd_valid_i        (ls_rd_valid_i),
      .ls_rd_ready_o        (ls_rd_ready_o),
      .ls_rd_addr_i         (ls_rd_addr_i),
      .ls_rd_data_valid_o   (ls_rd_data_valid_o),
      .ls_rd_data_ready_i   (ls_rd_data_ready_i),
      .ls_rd_data_o         (ls_rd_data_o),
      .ls_wr_valid_i        (ls_wr_valid_i),
      .ls_wr_ready_o        (ls_wr_ready_o),
      .ls_wr_addr_i         (ls_wr_addr_i),
      .ls_wr_data_i         (ls_wr_data_i),
      .ls_wr_be_i           (ls_wr_be_i),
      .ls_wr_done_o         (ls_wr_done_o),
      .copy_valid_i         (copy_valid_i),
      .copy_ready_o         (copy_ready_o),
      .copy_from_i          (copy_from_i),
      .copy_to_i            (copy_to_i),
      .copy_done_o          (copy_done_o),
      .lane_idx_o           (lane_idx),
      .vec_busy_i           (vec_busy_i),
      .lane_pending_o       (pending),
      .lane_alu_valid_o     (alu_valid),
      .lane_alu_ready_i     (alu_ready),
      .lane_alu_uop_o       (alu_uop),
      .lane_alu_range_o     (alu_range),
      .lane_mac_valid_o     (mac_valid),
      .lane_mac_ready_i     (mac_ready),
      .lane_mac_uop_o       (mac_uop),
      .lane_mac_range_o     (mac_range),
      .lane_alu_done_i      (alu_done),
      .lane_alu_sat_i       (alu_sat),
      .lane_mac_done_i      (mac_done),
      .lane_mac_sat_i       (mac_sat),
      .lane_red_valid_i     (red_valid),
      .lane_red_data_i      (red_data),
      .lane_red_ready_o     (red_ready),
      .lane_lsr_valid_o     (lsr_valid),
      .lane_lsr_ready_i     (lsr_ready),
      .lane_lsr_addr_o      (lsr_addr),
      .lane_lsr_data_valid_i(lsr_data_valid),
      .lane_lsr_data_i      (lsr_data),
      .lane_lsr_data_ready_o(lsr_data_ready),
      .lane_lsw_valid_o     (lsw_valid),
      .lane_lsw_ready_i     (lsw_ready),
      .lane_lsw_addr_o      (lsw_addr),
      .lane_lsw_data_o      (lsw_data),
      .lane_lsw_be_o        (lsw_be),
      .lane_lsw_done_i      (lsw_done),
      .lane_xr_valid_o      (xr_valid),
      .lane_xr_ready_i      (xr_ready),
      .lane_xr_addr_o       (xr_addr),
      .lane_xr_data_valid_i (xr_data_valid),
      .lane_xr_data_i       (xr_data),
      .lane_xr_data_ready_o (xr_data_ready),
      .lane_xw_valid_o      (xw_valid),
      .lane_xw_ready_i      (xw_ready),
      .lane_xw_addr_o       (xw_addr),
      .lane_xw_data_o       (xw_data),
      .lane_xw_done_i       (xw_done),
      .lane_v0_i            (v0),
      .xl_idle_o            (xl_idle)
  );

  wire [             SLOTS-1:0] slot_idle;
  wire [             SLOTS-1:0] slot_tst_done;
  wire [SLOTS*NK_TST_RES_W-1:0] slot_tst_result;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_lane
      localparam [NK_LHM_SLOT_W-1:0] SLOT_ID = slot;

      nk_lane u_lane (
          .clk_i           (clk_i),
          .clk_test_i      (clk_test_i),
          .rst_ni          (rst_ni),
          .tile_id_i       (tile_id_i),
          .slot_i          (SLOT_ID),
          .lane_idx_i      (lane_idx[slot*IW+:2]),
          .alu_valid_i     (alu_valid[slot]),
          .alu_ready_o     (alu_ready[slot]),
          .alu_uop_i       (alu_uop),
          .alu_range_i     (alu_range[slot*NK_LN_RANGE_W+:NK_LN_RANGE_W]),
          .mac_valid_i     (mac_valid[slot]),
          .mac_ready_o     (mac_ready[slot]),
          .mac_uop_i       (mac_uop),
          .mac_range_i     (mac_range[slot*NK_LN_RANGE_W+:NK_LN_RANGE_W]),
          .work_pending_i  (pending[slot]),
          .alu_done_o      (alu_done[slot]),
          .alu_done_sat_o  (alu_sat[slot]),
          .mac_done_o      (mac_done[slot]),
          .mac_done_sat_o  (mac_sat[slot]),
          .red_valid_o     (red_valid[slot]),
          .red_data_o      (red_data[slot*NK_LANE_W+:NK_LANE_W]),
          .red_ready_i     (red_ready[slot]),
          .lsr_valid_i     (lsr_valid[slot]),
          .lsr_ready_o     (lsr_ready[slot]),
          .lsr_addr_i      (lsr_addr),
          .lsr_data_valid_o(lsr_data_valid[slot]),
          .lsr_data_o      (lsr_data[slot*NK_LANE_W+:NK_LANE_W]),
          .lsr_data_ready_i(lsr_data_ready[slot]),
          .lsw_valid_i     (lsw_valid[slot]),
          .lsw_ready_o     (lsw_ready[slot]),
          .lsw_addr_i      (lsw_addr),
          .lsw_data_i      (lsw_data[slot*NK_LANE_W+:NK_LANE_W]),
          .lsw_be_i        (lsw_be[slot*8+:8]),
          .lsw_done_o      (lsw_done[slot]),
          .xr_valid_i      (xr_valid[slot*XR+:XR]),
          .xr_ready_o      (xr_ready[slot*XR+:XR]),
          .xr_addr_i       (xr_addr[slot*XR*AW+:XR*AW]),
          .xr_data_valid_o (xr_data_valid[slot*XR+:XR]),
          .xr_data_o       (xr_data[slot*XR*NK_LANE_W+:XR*NK_LANE_W]),
          .xr_data_ready_i (xr_data_ready[slot*XR+:XR]),
          .xw_valid_i      (xw_valid[slot]),
          .xw_ready_o      (xw_ready[slot]),
          .xw_addr_i       (xw_addr[slot*VA+:VA]),
          .xw_data_i       (xw_data[slot*NK_LANE_W+:NK_LANE_W]),
          .xw_done_o       (xw_done[slot]),
          .v0_o            (v0[slot*NK_LN_MASK_BITS+:NK_LN_MASK_BITS]),
          .idle_o          (slot_idle[slot]),
          .tst_valid_i     (tst_valid_i && (tst_slot_i == slot)),
          .tst_cmd_i       (tst_cmd_i),
          .tst_word_i      (tst_word_i),
          .tst_data_i      (tst_data_i),
          .tst_idle_i      (tst_idle_i),
          .tst_done_o      (slot_tst_done[slot]),
          .tst_result_o    (slot_tst_result[slot*NK_TST_RES_W+:NK_TST_RES_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- test answers
  // Only the lane addressed since the last ARM can answer.
  integer answer;

  always @* begin
    tst_done_o   = 1'b0;
    tst_result_o = {NK_TST_RES_W{1'b0}};
    for (answer = 0; answer < SLOTS; answer = answer + 1) begin
      tst_done_o = tst_done_o || slot_tst_done[answer];
      tst_result_o = tst_result_o |
          (slot_tst_result[answer*NK_TST_RES_W+:NK_TST_RES_W] & {NK_TST_RES_W{slot_tst_done[answer]}});
    end
  end

  // The cross-lane engine serves every slot, so its work counts against all of them.
  assign lane_idle_o = slot_idle & {SLOTS{xl_idle}};

  wire unused_bits = ^{lane_idx[SLOTS*IW-1:0]};

endmodule

// ============================================================================
// nk_xlane.v : cross-lane network, lane map and issue fan-out
// ============================================================================

module nk_xlane (
    clk_i,
    rst_ni,
    lane_map_i,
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
    lane_idx_o,
    vec_busy_i,
    lane_pending_o,
    lane_alu_valid_o,
    lane_alu_ready_i,
    lane_alu_uop_o,
    lane_alu_range_o,
    lane_mac_valid_o,
    lane_mac_ready_i,
    lane_mac_uop_o,
    lane_mac_range_o,
    lane_alu_done_i,
    lane_alu_sat_i,
    lane_mac_done_i,
    lane_mac_sat_i,
    lane_red_valid_i,
    lane_red_data_i,
    lane_red_ready_o,
    lane_lsr_valid_o,
    lane_lsr_ready_i,
    lane_lsr_addr_o,
    lane_lsr_data_valid_i,
    lane_lsr_data_i,
    lane_lsr_data_ready_o,
    lane_lsw_valid_o,
    lane_lsw_ready_i,
    lane_lsw_addr_o,
    lane_lsw_data_o,
    lane_lsw_be_o,
    lane_lsw_done_i,
    lane_xr_valid_o,
    lane_xr_ready_i,
    lane_xr_addr_o,
    lane_xr_data_valid_i,
    lane_xr_data_i,
    lane_xr_data_ready_o,
    lane_xw_valid_o,
    lane_xw_ready_i,
    lane_xw_addr_o,
    lane_xw_data_o,
    lane_xw_done_i,
    lane_v0_i,
    xl_idle_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam SLOTS = NK_LANE_SLOTS;
  localparam XR = 3;
  localparam AW = NK_VRF_ADDR_W;
  localparam VA = NK_LN_ADDR_W;
  localparam IW = NK_LANE_IDX_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_LN_MAP_W-1:0] lane_map_i;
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
  output reg [NK_GROUP_W-1:0] ls_rd_data_o;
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
  output wire [SLOTS*IW-1:0] lane_idx_o;
  input wire vec_busy_i;
  output wire [SLOTS-1:0] lane_pending_o;
  output wire [SLOTS-1:0] lane_alu_valid_o;
  input wire [SLOTS-1:0] lane_alu_ready_i;
  output wire [NK_LN_UOP_W-1:0] lane_alu_uop_o;
  output wire [SLOTS*NK_LN_RANGE_W-1:0] lane_alu_range_o;
  output wire [SLOTS-1:0] lane_mac_valid_o;
  input wire [SLOTS-1:0] lane_mac_ready_i;
  output wire [NK_LN_UOP_W-1:0] lane_mac_uop_o;
  output wire [SLOTS*NK_LN_RANGE_W-1:0] lane_mac_range_o;
  input wire [SLOTS-1:0] lane_alu_done_i;
  input wire [SLOTS-1:0] lane_alu_sat_i;
  input wire [SLOTS-1:0] lane_mac_done_i;
  input wire [SLOTS-1:0] lane_mac_sat_i;
  input wire [SLOTS-1:0] lane_red_valid_i;
  input wire [SLOTS*NK_LANE_W-1:0] lane_red_data_i;
  output wire [SLOTS-1:0] lane_red_ready_o;
  output wire [SLOTS-1:0] lane_lsr_valid_o;
  input wire [SLOTS-1:0] lane_lsr_ready_i;
  output wire [AW-1:0] lane_lsr_addr_o;
  input wire [SLOTS-1:0] lane_lsr_data_valid_i;
  input wire [SLOTS*NK_LANE_W-1:0] lane_lsr_data_i;
  output wire [SLOTS-1:0] lane_lsr_data_ready_o;
  output wire [SLOTS-1:0] lane_lsw_valid_o;
  input wire [SLOTS-1:0] lane_lsw_ready_i;
  output wire [AW-1:0] lane_lsw_addr_o;
  output reg [SLOTS*NK_LANE_W-1:0] lane_lsw_data_o;
  output reg [SLOTS*8-1:0] lane_lsw_be_o;
  input wire [SLOTS-1:0] lane_lsw_done_i;
  output wire [SLOTS*XR-1:0] lane_xr_valid_o;
  input wire [SLOTS*XR-1:0] lane_xr_ready_i;
  output wire [SLOTS*XR*AW-1:0] lane_xr_addr_o;
  input wire [SLOTS*XR-1:0] lane_xr_data_valid_i;
  input wire [SLOTS*XR*NK_LANE_W-1:0] lane_xr_data_i;
  output wire [SLOTS*XR-1:0] lane_xr_data_ready_o;
  output wire [SLOTS-1:0] lane_xw_valid_o;
  input wire [SLOTS-1:0] lane_xw_ready_i;
  output wire [SLOTS*VA-1:0] lane_xw_addr_o;
  output wire [SLOTS*NK_LANE_W-1:0] lane_xw_data_o;
  input wire [SLOTS-1:0] lane_xw_done_i;
  input wire [SLOTS*NK_LN_MASK_BITS-1:0] lane_v0_i;
  output wire xl_idle_o;

  // ==========================================================================
  // Lane map
  // ==========================================================================

  // The map is registered where it enters, with its per-slot decode, so no
  // path runs from lane_map_i to a lane port. It changes only while the
  // lanes are idle, and the array reports busy until the copy has caught up.
  reg [NK_LN_MAP_W-1:0] map_q;
  reg [SLOTS*IW-1:0] lane_idx_q;
  reg [SLOTS-1:0] mapped_q;
  reg [SLOTS*IW-1:0] lane_idx_d;
  reg [SLOTS-1:0] mapped_d;
  reg [IW-1:0] new_slot;
  reg [IW-1:0] slot;
  integer lane;

  always @* begin
    mapped_d   = {SLOTS{1'b0}};
    lane_idx_d = {(SLOTS * IW) {1'b0}};
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
      new_slot = lane_map_i[lane*IW+:IW];
      mapped_d[new_slot] = 1'b1;
      lane_idx_d[new_slot*IW+:IW] = lane[IW-1:0];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q      <= NK_LN_MAP_IDENTITY;
      lane_idx_q <= {3'd0, 3'd3, 3'd2, 3'd1, 3'd0};
      mapped_q   <= 5'b01111;
    end else begin
      map_q      <= lane_map_i;
      lane_idx_q <= lane_idx_d;
      mapped_q   <= mapped_d;
    end
  end

  assign lane_idx_o = lane_idx_q;

  reg [NK_LANES-1:0] all_alu_ready;
  reg [NK_LANES-1:0] all_mac_ready;
  reg [NK_LANES-1:0] all_lsr_ready;
  reg [NK_LANES-1:0] all_lsr_valid;
  reg [NK_LANES-1:0] all_lsw_ready;
  wire [NK_GROUP_W-1:0] wr_data;
  wire [31:0] wr_be;

  always @* begin
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
      slot = map_q[lane*IW+:IW];
      all_alu_ready[lane] = lane_alu_ready_i[slot];
      all_mac_ready[lane] = lane_mac_ready_i[slot];
      all_lsr_ready[lane] = lane_lsr_ready_i[slot];
      all_lsr_valid[lane] = lane_lsr_data_valid_i[slot];
      all_lsw_ready[lane] = lane_lsw_ready_i[slot];
      ls_rd_data_o[lane*NK_LANE_W+:NK_LANE_W] = lane_lsr_data_i[slot*NK_LANE_W+:NK_LANE_W];
    end
    lane_lsw_data_o = {(SLOTS * NK_LANE_W) {1'b0}};
    lane_lsw_be_o   = {(SLOTS * 8) {1'b0}};
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
      slot = map_q[lane*IW+:IW];
      lane_lsw_data_o[slot*NK_LANE_W+:NK_LANE_W] = wr_data[lane*NK_LANE_W+:NK_LANE_W];
      lane_lsw_be_o[slot*8+:8] = wr_be[lane*8+:8];
    end
  end

  wire [SLOTS-1:0] mapped = mapped_q;
  wire map_settled = (map_q == lane_map_i);

  // ---------------------------------------------------------------- element ranges
  // The body of every ALU and MAC word is worked out here once per slot and
  // sent with the micro-operation, so no lane computes it from vstart and vl.
  reg [SLOTS*2-1:0] slot_lane;

  always @* begin
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin
      slot_lane[2*lane+:2] = lane_idx_q[lane*IW+:2];
    end
  end

  wire [NK_LN_UOP_W-1:0] alu_uop;
  wire [NK_LN_UOP_W-1:0] mac_uop;

  nk_xlane_range u_alu_range (
      .vstart_i   (alu_uop[NK_LN_U_VSTART+:NK_VSTART_W]),
      .vl_i       (alu_uop[NK_LN_U_VL+:NK_VL_W]),
      .midx_i     (alu_uop[NK_LN_U_MIDX+:NK_LN_MIDX_W]),
      .slot_lane_i(slot_lane),
      .range_o    (lane_alu_range_o)
  );

  nk_xlane_range u_mac_range (
      .vstart_i   (mac_uop[NK_LN_U_VSTART+:NK_VSTART_W]),
      .vl_i       (mac_uop[NK_LN_U_VL+:NK_VL_W]),
      .midx_i     (mac_uop[NK_LN_U_MIDX+:NK_LN_MIDX_W]),
      .slot_lane_i(slot_lane),
      .range_o    (lane_mac_range_o)
  );

  // ==========================================================================
  // ALU and MAC issue
  // ==========================================================================

  // Every port's ready is a flip-flop in front of a second register, so it
  // never follows the lanes, the map or rst_ni in its own cycle. A
  // micro-operation goes to every mapped lane in the same cycle, so it
  // leaves the port only when all of them take it. The ALU and MAC ports
  // send every micro-operation from a register, one cycle after it is
  // taken, because the element ranges below take most of a cycle and
  // would otherwise run from nk_vseq's issue logic into the lanes' accept.
  wire alu_room;
  wire mac_room;
  wire alu_offer;
  wire mac_offer;
  wire alu_held;
  wire mac_held;
  wire alu_lanes_ready = (&all_alu_ready) && alu_room;
  wire mac_lanes_ready = (&all_mac_ready) && mac_room;
  wire alu_fire = alu_offer && alu_lanes_ready;
  wire mac_fire = mac_offer && mac_lanes_ready;

  nk_xlane_skid #(
      .WIDTH(NK_LN_UOP_W),
      .PASS (0)
  ) u_alu_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (1'b1),
      .in_valid_i (alu_valid_i),
      .in_ready_o (alu_ready_o),
      .in_data_i  (alu_uop_i),
      .out_valid_o(alu_offer),
      .out_ready_i(alu_lanes_ready),
      .out_data_o (alu_uop),
      .full_o     (alu_held)
  );

  nk_xlane_skid #(
      .WIDTH(NK_LN_UOP_W),
      .PASS (0)
  ) u_mac_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (1'b1),
      .in_valid_i (mac_valid_i),
      .in_ready_o (mac_ready_o),
      .in_data_i  (mac_uop_i),
      .out_valid_o(mac_offer),
      .out_ready_i(mac_lanes_ready),
      .out_data_o (mac_uop),
      .full_o     (mac_held)
  );

  assign lane_alu_valid_o = {SLOTS{alu_fire}} & mapped;
  assign lane_mac_valid_o = {SLOTS{mac_fire}} & mapped;
  assign lane_alu_uop_o = alu_uop;
  assign lane_mac_uop_o = mac_uop;

  // A mapped lane starts no test while nk_vseq holds or receives an
  // instruction, offers a micro-operation or has one waiting here, and a
  // running test yields to them. The spare has no work of its own and is
  // tested at any time.
  assign lane_pending_o   = {SLOTS{alu_valid_i || mac_valid_i || alu_held || mac_held || vec_busy_i}}
                          & mapped;

  nk_xlane_done u_alu_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lane_map_i (map_q),
      .issue_i    (alu_fire),
      .issue_tag_i(alu_uop[NK_LN_U_TAG+:NK_LN_TAG_W]),
      .lane_done_i(lane_alu_done_i),
      .lane_sat_i (lane_alu_sat_i),
      .room_o     (alu_room),
      .done_o     (alu_done_o),
      .done_tag_o (alu_done_tag_o),
      .done_sat_o (alu_done_sat_o)
  );

  nk_xlane_done u_mac_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lane_map_i (map_q),
      .issue_i    (mac_fire),
      .issue_tag_i(mac_uop[NK_LN_U_TAG+:NK_LN_TAG_W]),
      .lane_done_i(lane_mac_done_i),
      .lane_sat_i (lane_mac_sat_i),
      .room_o     (mac_room),
      .done_o     (mac_done_o),
      .done_tag_o (mac_done_tag_o),
      .done_sat_o (mac_done_sat_o)
  );

  assign vxsat_o = (alu_done_o && alu_done_sat_o) || (mac_done_o && mac_done_sat_o);

  // ==========================================================================
  // VRF port of nk_vlsu
  // ==========================================================================

  wire ls_wr_room;
  wire rd_offer;
  wire wr_offer;
  wire rd_held;
  wire wr_held;
  wire rd_lanes_ready = &all_lsr_ready;
  wire wr_lanes_ready = (&all_lsw_ready) && ls_wr_room;
  wire ls_rd_fire = rd_offer && rd_lanes_ready;
  wire ls_wr_fire = wr_offer && wr_lanes_ready;
  wire [NK_LN_TAG_W-1:0] unused_ls_tag;
  wire unused_ls_sat;

  nk_xlane_skid #(
      .WIDTH(AW)
  ) u_rd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (1'b1),
      .in_valid_i (ls_rd_valid_i),
      .in_ready_o (ls_rd_ready_o),
      .in_data_i  (ls_rd_addr_i),
      .out_valid_o(rd_offer),
      .out_ready_i(rd_lanes_ready),
      .out_data_o (lane_lsr_addr_o),
      .full_o     (rd_held)
  );

  nk_xlane_skid #(
      .WIDTH(AW + 32 + NK_GROUP_W)
  ) u_wr_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (1'b1),
      .in_valid_i (ls_wr_valid_i),
      .in_ready_o (ls_wr_ready_o),
      .in_data_i  ({ls_wr_addr_i, ls_wr_be_i, ls_wr_data_i}),
      .out_valid_o(wr_offer),
      .out_ready_i(wr_lanes_ready),
      .out_data_o ({lane_lsw_addr_o, wr_be, wr_data}),
      .full_o     (wr_held)
  );

  assign lane_lsr_valid_o      = {SLOTS{ls_rd_fire}} & mapped;
  assign ls_rd_data_valid_o    = &all_lsr_valid;
  assign lane_lsr_data_ready_o = {SLOTS{ls_rd_data_valid_o && ls_rd_data_ready_i}} & mapped;
  assign lane_lsw_valid_o      = {SLOTS{ls_wr_fire}} & mapped;

  nk_xlane_done #(
      .TAGGED(0)
  ) u_ls_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lane_map_i (map_q),
      .issue_i    (ls_wr_fire),
      .issue_tag_i({NK_LN_TAG_W{1'b0}}),
      .lane_done_i(lane_lsw_done_i),
      .lane_sat_i ({SLOTS{1'b0}}),
      .room_o     (ls_wr_room),
      .done_o     (ls_wr_done_o),
      .done_tag_o (unused_ls_tag),
      .done_sat_o (unused_ls_sat)
  );

  // ==========================================================================
  // Cross-lane engine
  // ==========================================================================

  wire                   xl_ready;
  wire                   xl_offer;
  wire                   xl_held;
  wire                   xl_open;
  wire [NK_XL_UOP_W-1:0] xl_uop;
  wire                   eng_valid;
  wire                   eng_ready;
  wire [NK_XL_UOP_W-1:0] eng_uop;
  wire                   eng_done;
  wire                   eng_idle;
  wire                   copy_idle;

  // The port closes from the cycle after a copy is taken until its last
  // word is written.
  nk_xlane_skid #(
      .WIDTH(NK_XL_UOP_W)
  ) u_xl_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (xl_open),
      .in_valid_i (xl_valid_i),
      .in_ready_o (xl_ready_o),
      .in_data_i  (xl_uop_i),
      .out_valid_o(xl_offer),
      .out_ready_i(xl_ready),
      .out_data_o (xl_uop),
      .full_o     (xl_held)
  );

  nk_xlane_copy u_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .copy_valid_i(copy_valid_i && copy_ready_o),
      .copy_ready_o(copy_ready_o),
      .copy_from_i (copy_from_i),
      .copy_to_i   (copy_to_i),
      .copy_done_o (copy_done_o),
      .xl_valid_i  (xl_offer),
      .xl_ready_o  (xl_ready),
      .xl_uop_i    (xl_uop),
      .xl_open_o   (xl_open),
      .xl_done_o   (xl_done_o),
      .eng_valid_o (eng_valid),
      .eng_ready_i (eng_ready),
      .eng_uop_o   (eng_uop),
      .eng_done_i  (eng_done),
      .eng_idle_i  (eng_idle),
      .idle_o      (copy_idle)
  );

  nk_xlane_eng u_eng (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lane_map_i     (map_q),
      .mapped_i       (mapped_q),
      .xl_valid_i     (eng_valid),
      .xl_ready_o     (eng_ready),
      .xl_uop_i       (eng_uop),
      .xl_done_o      (eng_done),
      .xl_done_tag_o  (xl_done_tag_o),
      .xl_done_data_o (xl_done_data_o),
      .xr_valid_o     (lane_xr_valid_o),
      .xr_ready_i     (lane_xr_ready_i),
      .xr_addr_o      (lane_xr_addr_o),
      .xr_data_valid_i(lane_xr_data_valid_i),
      .xr_data_i      (lane_xr_data_i),
      .xr_data_ready_o(lane_xr_data_ready_o),
      .xw_valid_o     (lane_xw_valid_o),
      .xw_ready_i     (lane_xw_ready_i),
      .xw_addr_o      (lane_xw_addr_o),
      .xw_data_o      (lane_xw_data_o),
      .xw_done_i      (lane_xw_done_i),
      .red_valid_i    (lane_red_valid_i),
      .red_data_i     (lane_red_data_i),
      .red_ready_o    (lane_red_ready_o),
      .v0_i           (lane_v0_i),
      .idle_o         (eng_idle)
  );

  // A transfer waiting in a port register is work in flight.
  wire ports_empty = !(alu_held || mac_held || xl_held || rd_held || wr_held);

  assign xl_idle_o = eng_idle && copy_idle && map_settled && ports_empty;

  wire unused_bits = ^{unused_ls_tag, unused_ls_sat};

endmodule

// ============================================================================
// nk_lane_en.v : element enables from vstart, vl and v0
// ============================================================================

module nk_lane_en (
    uop_i,
    lane_idx_i,
    v0_i,
    v0_data_i,
    count_i,
    en_o,
    full_o,
    v0_window_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  input wire [NK_LN_UOP_W-1:0] uop_i;
  input wire [1:0] lane_idx_i;
  input wire [NK_LN_MASK_BITS-1:0] v0_i;
  input wire v0_data_i;
  input wire [6:0] count_i;
  output reg [63:0] en_o;
  output wire full_o;
  output wire [7:0] v0_window_o;

  wire vm = uop_i[NK_LN_U_VM];
  wire [NK_LN_MIDX_W-1:0] midx = uop_i[NK_LN_U_MIDX+:NK_LN_MIDX_W];
  wire [NK_VSTART_W-1:0] vstart = uop_i[NK_LN_U_VSTART+:NK_VSTART_W];
  wire [NK_VL_W-1:0] vl = uop_i[NK_LN_U_VL+:NK_VL_W];

  // Lane-local index j holds element 4j + lane, so the body vstart <= i < vl
  // becomes lo <= j < hi with both bounds rounded up.
  wire [9:0] lo_num = {1'b0, vstart} + 10'd3 - {8'd0, lane_idx_i};
  wire [10:0] hi_num = {1'b0, vl} + 11'd3 - {9'd0, lane_idx_i};
  wire [7:0] body_lo = ({1'b0, vstart} > {8'd0, lane_idx_i}) ? lo_num[9:2] : 8'd0;
  wire [7:0] body_hi = ({1'b0, vl} > {9'd0, lane_idx_i}) ? hi_num[9:2] : 8'd0;

  wire [NK_LN_MASK_BITS-1:0] v0_window = v0_i >> midx;

  reg [7:0] index;
  integer k;

  always @* begin
    for (k = 0; k < 64; k = k + 1) begin
      index   = {1'b0, midx} + k[7:0];
      en_o[k] = (index >= body_lo) && (index < body_hi) && (vm || v0_data_i || v0_window[k]);
    end
  end

  assign v0_window_o = v0_window[7:0];
  assign full_o      = (body_lo <= {1'b0, midx}) && ({1'b0, midx} + {1'b0, count_i} <= body_hi);

  wire unused_bits = ^{lo_num[1:0], hi_num[10], hi_num[1:0], v0_window[127:64]};

endmodule

// ============================================================================
// nk_xlane_range.v : element range of one lane word for every slot
// ============================================================================

module nk_xlane_range (
    vstart_i,
    vl_i,
    midx_i,
    slot_lane_i,
    range_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam SLOTS = NK_LANE_SLOTS;

  input wire [NK_VSTART_W-1:0] vstart_i;
  input wire [NK_VL_W-1:0] vl_i;
  input wire [NK_LN_MIDX_W-1:0] midx_i;
  input wire [SLOTS*2-1:0] slot_lane_i;
  output reg [SLOTS*NK_LN_RANGE_W-1:0] range_o;

  // Element 4j + lane sits at lane-local index j, and the word holds j from
  // midx on. The body vstart <= i < vl becomes lo <= k < hi in the word, with
  // lo = ceil((vstart - lane) / 4) - midx and hi alike from vl. The bounds of
  // each logical lane are formed once and routed to the slot that serves it.
  function automatic [NK_LN_BOUND_W-1:0] clamp;
    input [7:0] body;
    input [NK_LN_MIDX_W-1:0] first;
    reg [8:0] offset;
    begin
      offset = {1'b0, body} - {2'b0, first};
      if (offset[8]) begin
        clamp = {NK_LN_BOUND_W{1'b0}};
      end else if (offset[7] || (offset[6] && (offset[5:0] != 6'd0))) begin
        clamp = 7'd64;
      end else begin
        clamp = offset[NK_LN_BOUND_W-1:0];
      end
    end
  endfunction

  reg [NK_LANES*NK_LN_RANGE_W-1:0] lane_range;
  reg [9:0] lo_sum;
  reg [10:0] hi_sum;
  integer lane;
  integer slot;

  always @* begin
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
      lo_sum = {1'b0, vstart_i} + 10'd3 - lane[9:0];
      hi_sum = {1'b0, vl_i} + 11'd3 - lane[10:0];
      lane_range[lane*NK_LN_RANGE_W+NK_LN_R_LO+:NK_LN_BOUND_W] = clamp(lo_sum[9:2], midx_i);
      lane_range[lane*NK_LN_RANGE_W+NK_LN_R_HI+:NK_LN_BOUND_W] = clamp(hi_sum[9:2], midx_i);
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      range_o[slot*NK_LN_RANGE_W+:NK_LN_RANGE_W] =
          lane_range[slot_lane_i[2*slot+:2]*NK_LN_RANGE_W+:NK_LN_RANGE_W];
    end
  end

  wire unused_bits = ^{lo_sum[1:0], hi_sum[10], hi_sum[1:0]};

endmodule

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
  // lo = ceil((vstart - lane) / 4) - midx, and hi alike from vl. The part
  // common to all slots is formed once.
  wire signed [11:0] lo_base = $signed({3'd0, vstart_i}) + 12'sd3 - $signed({3'd0, midx_i, 2'd0});
  wire signed [11:0] hi_base = $signed({2'd0, vl_i}) + 12'sd3 - $signed({3'd0, midx_i, 2'd0});

  function automatic [NK_LN_BOUND_W-1:0] clamp;
    input signed [11:0] base;
    input [1:0] lane;
    reg signed [11:0] quarter;
    begin
      quarter = (base - $signed({10'd0, lane})) >>> 2;
      if (quarter < 0) begin
        clamp = {NK_LN_BOUND_W{1'b0}};
      end else if (quarter > 12'sd64) begin
        clamp = 7'd64;
      end else begin
        clamp = quarter[NK_LN_BOUND_W-1:0];
      end
    end
  endfunction

  integer slot;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      range_o[slot*NK_LN_RANGE_W+NK_LN_R_LO+:NK_LN_BOUND_W] =
          clamp(lo_base, slot_lane_i[2*slot+:2]);
      range_o[slot*NK_LN_RANGE_W+NK_LN_R_HI+:NK_LN_BOUND_W] =
          clamp(hi_base, slot_lane_i[2*slot+:2]);
    end
  end

endmodule

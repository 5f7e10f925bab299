// ============================================================================
// nk_vlsu_unpack.v : lane layout to memory byte order
// ============================================================================

module nk_vlsu_unpack (
    layout_i,
    lane_i,
    mem_o
);

  `include "nk_vec.vh"

  localparam GROUP_BYTES = NK_GROUP_W / 8;
  localparam LANE_BYTES = NK_LANE_W / 8;

  // layout codes
  localparam [2:0] LAY_E8 = 3'd0;
  localparam [2:0] LAY_E16 = 3'd1;
  localparam [2:0] LAY_E32 = 3'd2;
  localparam [2:0] LAY_E64 = 3'd3;

  input wire [2:0] layout_i;
  input wire [NK_GROUP_W-1:0] lane_i;
  output reg [NK_GROUP_W-1:0] mem_o;

  // Memory byte b of the group is byte q of element k = b / eb, which sits in
  // logical lane k mod 4 at lane byte (k / 4) * eb + q; mask bit i sits in
  // lane i mod 4 at lane bit i / 4.
  wire [NK_GROUP_W-1:0] by_eew  [0:3];
  wire [NK_GROUP_W-1:0] by_bits;

  genvar eew;
  genvar b;
  generate
    for (eew = 0; eew < 4; eew = eew + 1) begin : g_eew
      for (b = 0; b < GROUP_BYTES; b = b + 1) begin : g_byte
        localparam EB = 1 << eew;
        localparam ELEM = b / EB;
        localparam LANE = ELEM % NK_LANES;
        localparam LBYTE = (ELEM / NK_LANES) * EB + (b % EB);
        localparam SRC = LANE * LANE_BYTES + LBYTE;
        assign by_eew[eew][b*8+:8] = lane_i[SRC*8+:8];
      end
    end
    for (b = 0; b < NK_GROUP_W; b = b + 1) begin : g_bit
      localparam LANE_B = b % NK_LANES;
      localparam SRC_B = LANE_B * NK_LANE_W + b / NK_LANES;
      assign by_bits[b] = lane_i[SRC_B];
    end
  endgenerate

  always @(*) begin
    case (layout_i)
      LAY_E8:  mem_o = by_eew[0];
      LAY_E16: mem_o = by_eew[1];
      LAY_E32: mem_o = by_eew[2];
      LAY_E64: mem_o = by_eew[3];
      default: mem_o = by_bits;
    endcase
  end

endmodule

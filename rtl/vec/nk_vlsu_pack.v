// ============================================================================
// nk_vlsu_pack.v : memory byte order to lane layout
// ============================================================================

module nk_vlsu_pack (
    layout_i,
    mem_i,
    be_i,
    lane_o,
    be_o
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
  input wire [NK_GROUP_W-1:0] mem_i;
  input wire [GROUP_BYTES-1:0] be_i;
  output reg [NK_GROUP_W-1:0] lane_o;
  output reg [GROUP_BYTES-1:0] be_o;

  // ==========================================================================
  // Byte permutations for EEW 8 to 64
  // ==========================================================================

  // Memory byte b of the group is byte q of element k = b / eb, which sits in
  // logical lane k mod 4 at lane byte (k / 4) * eb + q.
  wire [ NK_GROUP_W-1:0] by_eew  [0:3];
  wire [GROUP_BYTES-1:0] be_eew  [0:3];
  wire [ NK_GROUP_W-1:0] by_bits;
  wire [GROUP_BYTES-1:0] be_bits;

  genvar eew;
  genvar b;
  generate
    for (eew = 0; eew < 4; eew = eew + 1) begin : g_eew
      for (b = 0; b < GROUP_BYTES; b = b + 1) begin : g_byte
        localparam EB = 1 << eew;
        localparam ELEM = b / EB;
        localparam LANE = ELEM % NK_LANES;
        localparam LBYTE = (ELEM / NK_LANES) * EB + (b % EB);
        localparam DST = LANE * LANE_BYTES + LBYTE;
        assign by_eew[eew][DST*8+:8] = mem_i[b*8+:8];
        assign be_eew[eew][DST]      = be_i[b];
      end
    end

    // ========================================================================
    // Bit permutation for mask registers
    // ========================================================================

    // Mask bit i goes to logical lane i mod 4 at lane bit i / 4. Lane byte m
    // gathers memory bytes 4m to 4m + 3, so it is written when any of them is.
    for (b = 0; b < NK_GROUP_W; b = b + 1) begin : g_bit
      localparam LANE_B = b % NK_LANES;
      localparam DST_B = LANE_B * NK_LANE_W + b / NK_LANES;
      assign by_bits[DST_B] = mem_i[b];
    end
    for (b = 0; b < GROUP_BYTES; b = b + 1) begin : g_bit_be
      localparam MBYTE = b % LANE_BYTES;
      assign be_bits[b] = |be_i[MBYTE*4+:4];
    end
  endgenerate

  // ==========================================================================
  // Layout select
  // ==========================================================================

  always @(*) begin
    case (layout_i)
      LAY_E8: begin
        lane_o = by_eew[0];
        be_o   = be_eew[0];
      end
      LAY_E16: begin
        lane_o = by_eew[1];
        be_o   = be_eew[1];
      end
      LAY_E32: begin
        lane_o = by_eew[2];
        be_o   = be_eew[2];
      end
      LAY_E64: begin
        lane_o = by_eew[3];
        be_o   = be_eew[3];
      end
      default: begin
        lane_o = by_bits;
        be_o   = be_bits;
      end
    endcase
  end

endmodule

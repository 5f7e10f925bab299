// ============================================================================
// nk_lane_mul.v : 17x17 signed multiplier, radix-4 Booth
// ============================================================================

module nk_lane_mul (
    x_i,
    y_i,
    product_o
);

  input wire [16:0] x_i;
  input wire [16:0] y_i;
  output wire [33:0] product_o;

  localparam ROWS = 9;

  // Each row is a signed 18-bit multiple of x. Its sign bit is inverted and
  // the weight of every row's sign is taken back by one constant, so no row
  // needs sign extension: -s * 2^17 = ~s * 2^17 - 2^17.
  localparam [33:0] SIGN_WEIGHTS = 34'h2_aaaa_0000;
  localparam [33:0] SIGN_TAKEBACK = ~SIGN_WEIGHTS + 34'd1;

  // ---------------------------------------------------------------- recoding
  // Digit i of y is -2, -1, 0, 1 or 2, from bits 2i + 1, 2i and 2i - 1.
  wire    [    18:0] y_bits = {y_i[16], y_i, 1'b0};
  reg     [     2:0] group;
  reg     [    17:0] magnitude;
  reg     [    17:0] row                           [0:ROWS-1];
  reg     [ROWS-1:0] negative;
  integer            idx;

  always @* begin
    for (idx = 0; idx < ROWS; idx = idx + 1) begin
      group = y_bits[2*idx+:3];
      case (group)
        3'b001, 3'b010, 3'b101, 3'b110: magnitude = {x_i[16], x_i};
        3'b011, 3'b100:                 magnitude = {x_i, 1'b0};
        default:                        magnitude = 18'd0;
      endcase
      negative[idx] = group[2] & ~(group[1] & group[0]);
      row[idx] = magnitude ^ {18{negative[idx]}};
      row[idx][17] = ~row[idx][17];
    end
  end

  // ---------------------------------------------------------------- sum
  // A negative row is the inverted multiple plus one at its lowest bit.
  wire [33:0] increments = {
    17'd0,
    negative[8],
    1'b0,
    negative[7],
    1'b0,
    negative[6],
    1'b0,
    negative[5],
    1'b0,
    negative[4],
    1'b0,
    negative[3],
    1'b0,
    negative[2],
    1'b0,
    negative[1],
    1'b0,
    negative[0]
  };

  assign product_o = {16'd0, row[0]} + {14'd0, row[1], 2'd0} + {12'd0, row[2], 4'd0} +
      {10'd0, row[3], 6'd0} + {8'd0, row[4], 8'd0} + {6'd0, row[5], 10'd0} +
      {4'd0, row[6], 12'd0} + {2'd0, row[7], 14'd0} + {row[8], 16'd0} + increments +
      SIGN_TAKEBACK;

endmodule

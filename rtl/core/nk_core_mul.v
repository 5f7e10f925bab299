// ============================================================================
// nk_core_mul.v : three-stage 64x64 Booth radix-4 multiplier
// ============================================================================

module nk_core_mul (
    clk_i,
    s1_en_i,
    s2_en_i,
    fn_i,
    word_i,
    a_i,
    b_i,
    result_o
);

  // ---------------------------------------------------------------- functions
  localparam [1:0] FN_MUL = 2'b00;
  localparam [1:0] FN_MULH = 2'b01;
  localparam [1:0] FN_MULHSU = 2'b10;

  // ---------------------------------------------------------------- geometry
  // The operands are extended to 65 bits, signed or not, and the second is
  // recoded into 33 radix-4 digits. Each partial product is 67 bits.
  localparam DIGITS = 33;
  localparam PP_W = 67;
  localparam PROD_W = 128;
  localparam HALF = PROD_W / 2;
  localparam ROWS = DIGITS + 1;

  input wire clk_i;
  input wire s1_en_i;
  input wire s2_en_i;
  input wire [1:0] fn_i;
  input wire word_i;
  input wire [63:0] a_i;
  input wire [63:0] b_i;
  output reg [63:0] result_o;

  // ---------------------------------------------------------------- carry-save helpers
  function [PROD_W-1:0] csa_sum;
    input [PROD_W-1:0] x;
    input [PROD_W-1:0] y;
    input [PROD_W-1:0] z;
    begin
      csa_sum = x ^ y ^ z;
    end
  endfunction

  function [PROD_W-1:0] csa_carry;
    input [PROD_W-1:0] x;
    input [PROD_W-1:0] y;
    input [PROD_W-1:0] z;
    begin
      csa_carry = ((x & y) | (x & z) | (y & z)) << 1;
    end
  endfunction

  // ---------------------------------------------------------------- stage 1: partial products
  // A partial product P = d x a is written as its low 66 bits plus the
  // inverted sign at bit 66, which adds 2^66 too many; one constant row takes
  // those surpluses back. A negative digit complements the row, and its +1
  // enters the next row in a bit below that row's first product bit.
  wire a_signed = (fn_i == FN_MULH) || (fn_i == FN_MULHSU);
  wire b_signed = (fn_i == FN_MULH);
  wire [64:0] a_ext = {a_signed && a_i[63], a_i};
  wire [66:0] b_code = {{2{b_signed && b_i[63]}}, b_i, 1'b0};

  reg [PROD_W-1:0] rows[0:ROWS-1];
  reg [PP_W-1:0] magnitude;
  reg [PP_W-1:0] product;
  reg [2:0] triplet;
  reg negative;
  reg carry_in;
  reg [PROD_W-1:0] surplus;
  integer digit;

  always @(*) begin
    carry_in = 1'b0;
    surplus  = {PROD_W{1'b0}};
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      triplet = b_code[2*digit+:3];
      case (triplet)
        3'b001, 3'b010: magnitude = {{2{a_ext[64]}}, a_ext};
        3'b101, 3'b110: magnitude = {{2{a_ext[64]}}, a_ext};
        3'b011, 3'b100: magnitude = {a_ext[64], a_ext, 1'b0};
        default:        magnitude = {PP_W{1'b0}};
      endcase
      negative = triplet[2] && (triplet != 3'b111);
      product = negative ? ~magnitude : magnitude;
      rows[digit] = {{(PROD_W - PP_W) {1'b0}}, !product[PP_W-1], product[PP_W-2:0]} << (2 * digit);
      if (digit > 0) begin
        rows[digit][2*digit-2] = carry_in;
      end
      carry_in = negative;
      surplus  = surplus + ({{(PROD_W - 1) {1'b0}}, 1'b1} << (PP_W - 1 + 2 * digit));
    end
    // The last digit's +1 sits in bit 64 of the constant row, which is free
    // because the constant has no bit below 66.
    rows[ROWS-1] = (~surplus + {{(PROD_W - 1) {1'b0}}, 1'b1}) | ({{(PROD_W - 1) {1'b0}}, carry_in}
                                                               << (2 * DIGITS - 2));
  end

  // Thirty-four rows to two in eight levels
  wire [PROD_W-1:0] level1[0:22];
  wire [PROD_W-1:0] level2[0:15];
  wire [PROD_W-1:0] level3[0:10];
  wire [PROD_W-1:0] level4[ 0:7];
  wire [PROD_W-1:0] level5[ 0:5];
  wire [PROD_W-1:0] level6[ 0:3];
  wire [PROD_W-1:0] level7[ 0:2];

  genvar g;
  generate
    for (g = 0; g < 11; g = g + 1) begin : g_level1
      assign level1[2*g]   = csa_sum(rows[3*g], rows[3*g+1], rows[3*g+2]);
      assign level1[2*g+1] = csa_carry(rows[3*g], rows[3*g+1], rows[3*g+2]);
    end
    for (g = 0; g < 7; g = g + 1) begin : g_level2
      assign level2[2*g]   = csa_sum(level1[3*g], level1[3*g+1], level1[3*g+2]);
      assign level2[2*g+1] = csa_carry(level1[3*g], level1[3*g+1], level1[3*g+2]);
    end
    for (g = 0; g < 5; g = g + 1) begin : g_level3
      assign level3[2*g]   = csa_sum(level2[3*g], level2[3*g+1], level2[3*g+2]);
      assign level3[2*g+1] = csa_carry(level2[3*g], level2[3*g+1], level2[3*g+2]);
    end
    for (g = 0; g < 3; g = g + 1) begin : g_level4
      assign level4[2*g]   = csa_sum(level3[3*g], level3[3*g+1], level3[3*g+2]);
      assign level4[2*g+1] = csa_carry(level3[3*g], level3[3*g+1], level3[3*g+2]);
    end
    for (g = 0; g < 2; g = g + 1) begin : g_level5
      assign level5[2*g]   = csa_sum(level4[3*g], level4[3*g+1], level4[3*g+2]);
      assign level5[2*g+1] = csa_carry(level4[3*g], level4[3*g+1], level4[3*g+2]);
    end
    for (g = 0; g < 2; g = g + 1) begin : g_level6
      assign level6[2*g]   = csa_sum(level5[3*g], level5[3*g+1], level5[3*g+2]);
      assign level6[2*g+1] = csa_carry(level5[3*g], level5[3*g+1], level5[3*g+2]);
    end
  endgenerate

  // Rows left over at each level pass straight on
  assign level1[22] = rows[33];
  assign level2[14] = level1[21];
  assign level2[15] = level1[22];
  assign level3[10] = level2[15];
  assign level4[6]  = level3[9];
  assign level4[7]  = level3[10];
  assign level5[4]  = level4[6];
  assign level5[5]  = level4[7];
  assign level7[0]  = csa_sum(level6[0], level6[1], level6[2]);
  assign level7[1]  = csa_carry(level6[0], level6[1], level6[2]);
  assign level7[2]  = level6[3];

  wire [PROD_W-1:0] tree_sum = csa_sum(level7[0], level7[1], level7[2]);
  wire [PROD_W-1:0] tree_carry = csa_carry(level7[0], level7[1], level7[2]);

  // The stage registers hold data that travels with the instruction in MEM
  // and WB, so they are not reset.
  reg [PROD_W-1:0] s2_sum_q;
  reg [PROD_W-1:0] s2_carry_q;
  reg [1:0] s2_fn_q;
  reg s2_word_q;

  always @(posedge clk_i) begin
    if (s1_en_i) begin
      s2_sum_q   <= tree_sum;
      s2_carry_q <= tree_carry;
      s2_fn_q    <= fn_i;
      s2_word_q  <= word_i;
    end
  end

  // ---------------------------------------------------------------- stage 2: lower half
  wire [HALF:0] low_sum = {1'b0, s2_sum_q[HALF-1:0]} + {1'b0, s2_carry_q[HALF-1:0]};

  reg [HALF-1:0] s3_low_q;
  reg s3_cin_q;
  reg [HALF-1:0] s3_sum_q;
  reg [HALF-1:0] s3_carry_q;
  reg [1:0] s3_fn_q;
  reg s3_word_q;

  always @(posedge clk_i) begin
    if (s2_en_i) begin
      s3_low_q   <= low_sum[HALF-1:0];
      s3_cin_q   <= low_sum[HALF];
      s3_sum_q   <= s2_sum_q[PROD_W-1:HALF];
      s3_carry_q <= s2_carry_q[PROD_W-1:HALF];
      s3_fn_q    <= s2_fn_q;
      s3_word_q  <= s2_word_q;
    end
  end

  // ---------------------------------------------------------------- stage 3: upper half
  wire [HALF-1:0] high = s3_sum_q + s3_carry_q + {{(HALF - 1) {1'b0}}, s3_cin_q};

  always @(*) begin
    if (s3_word_q) begin
      result_o = {{32{s3_low_q[31]}}, s3_low_q[31:0]};
    end else if (s3_fn_q == FN_MUL) begin
      result_o = s3_low_q;
    end else begin
      result_o = high;
    end
  end

endmodule

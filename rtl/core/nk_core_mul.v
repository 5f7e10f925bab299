// ============================================================================
// nk_core_mul.v : three-stage 64x64 multiplier
// ============================================================================

module nk_core_mul (
    clk_i,
    rst_ni,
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

  localparam DIGITS = 4;
  localparam DIGIT_W = 16;
  localparam PROD_W = 128;
  localparam ROWS = 11;

  input wire clk_i;
  input wire rst_ni;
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

  // ---------------------------------------------------------------- stage 1: digit products
  wire           a_signed = (fn_i == FN_MULH) || (fn_i == FN_MULHSU);
  wire           b_signed = (fn_i == FN_MULH);
  wire    [63:0] corr_a = (a_signed && a_i[63]) ? b_i : 64'd0;
  wire    [63:0] corr_b = (b_signed && b_i[63]) ? a_i : 64'd0;

  reg     [31:0] pp                                                  [0:DIGITS*DIGITS-1];
  reg     [31:0] s2_pp_q                                             [0:DIGITS*DIGITS-1];
  reg     [63:0] s2_corr_a_q;
  reg     [63:0] s2_corr_b_q;
  reg     [ 1:0] s2_fn_q;
  reg            s2_word_q;

  integer        i;
  integer        j;

  always @(*) begin
    for (i = 0; i < DIGITS; i = i + 1) begin
      for (j = 0; j < DIGITS; j = j + 1) begin
        pp[i*DIGITS+j] = a_i[i*DIGIT_W+:DIGIT_W] * b_i[j*DIGIT_W+:DIGIT_W];
      end
    end
  end

  integer p;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (p = 0; p < DIGITS * DIGITS; p = p + 1) begin
        s2_pp_q[p] <= 32'd0;
      end
      s2_corr_a_q <= 64'd0;
      s2_corr_b_q <= 64'd0;
      s2_fn_q     <= FN_MUL;
      s2_word_q   <= 1'b0;
    end else if (s1_en_i) begin
      for (p = 0; p < DIGITS * DIGITS; p = p + 1) begin
        s2_pp_q[p] <= pp[p];
      end
      s2_corr_a_q <= corr_a;
      s2_corr_b_q <= corr_b;
      s2_fn_q     <= fn_i;
      s2_word_q   <= word_i;
    end
  end

  // ---------------------------------------------------------------- stage 2: carry-save tree
  // Products a_i * b_j and a_i * b_(j+2) do not overlap, so each pair is
  // concatenated into one row. The signed corrections are subtracted from the
  // upper half as inverted rows plus two at bit 64.
  reg [PROD_W-1:0] row[0:ROWS-1];

  integer r;

  always @(*) begin
    for (r = 0; r < DIGITS; r = r + 1) begin
      row[2*r]   = {64'd0, s2_pp_q[r*DIGITS+2], s2_pp_q[r*DIGITS+0]} << (DIGIT_W * r);
      row[2*r+1] = {64'd0, s2_pp_q[r*DIGITS+3], s2_pp_q[r*DIGITS+1]} << (DIGIT_W * (r + 1));
    end
    row[8]  = {~s2_corr_a_q, 64'd0};
    row[9]  = {~s2_corr_b_q, 64'd0};
    row[10] = {62'd0, 2'b10, 64'd0};
  end

  wire [PROD_W-1:0] l1_s0 = csa_sum(row[0], row[1], row[2]);
  wire [PROD_W-1:0] l1_c0 = csa_carry(row[0], row[1], row[2]);
  wire [PROD_W-1:0] l1_s1 = csa_sum(row[3], row[4], row[5]);
  wire [PROD_W-1:0] l1_c1 = csa_carry(row[3], row[4], row[5]);
  wire [PROD_W-1:0] l1_s2 = csa_sum(row[6], row[7], row[8]);
  wire [PROD_W-1:0] l1_c2 = csa_carry(row[6], row[7], row[8]);

  wire [PROD_W-1:0] l2_s0 = csa_sum(l1_s0, l1_c0, l1_s1);
  wire [PROD_W-1:0] l2_c0 = csa_carry(l1_s0, l1_c0, l1_s1);
  wire [PROD_W-1:0] l2_s1 = csa_sum(l1_c1, l1_s2, l1_c2);
  wire [PROD_W-1:0] l2_c1 = csa_carry(l1_c1, l1_s2, l1_c2);

  wire [PROD_W-1:0] l3_s0 = csa_sum(l2_s0, l2_c0, l2_s1);
  wire [PROD_W-1:0] l3_c0 = csa_carry(l2_s0, l2_c0, l2_s1);
  wire [PROD_W-1:0] l3_s1 = csa_sum(l2_c1, row[9], row[10]);
  wire [PROD_W-1:0] l3_c1 = csa_carry(l2_c1, row[9], row[10]);

  wire [PROD_W-1:0] l4_s0 = csa_sum(l3_s0, l3_c0, l3_s1);
  wire [PROD_W-1:0] l4_c0 = csa_carry(l3_s0, l3_c0, l3_s1);

  wire [PROD_W-1:0] l5_s0 = csa_sum(l4_s0, l4_c0, l3_c1);
  wire [PROD_W-1:0] l5_c0 = csa_carry(l4_s0, l4_c0, l3_c1);

  // The lower half is added here, so WB adds only the upper half.
  localparam HALF = PROD_W / 2;

  wire [  HALF:0] low_sum = {1'b0, l5_s0[HALF-1:0]} + {1'b0, l5_c0[HALF-1:0]};

  reg  [HALF-1:0] s3_low_q;
  reg             s3_cin_q;
  reg  [HALF-1:0] s3_sum_q;
  reg  [HALF-1:0] s3_carry_q;
  reg  [     1:0] s3_fn_q;
  reg             s3_word_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_low_q   <= {HALF{1'b0}};
      s3_cin_q   <= 1'b0;
      s3_sum_q   <= {HALF{1'b0}};
      s3_carry_q <= {HALF{1'b0}};
      s3_fn_q    <= FN_MUL;
      s3_word_q  <= 1'b0;
    end else if (s2_en_i) begin
      s3_low_q   <= low_sum[HALF-1:0];
      s3_cin_q   <= low_sum[HALF];
      s3_sum_q   <= l5_s0[PROD_W-1:HALF];
      s3_carry_q <= l5_c0[PROD_W-1:HALF];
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

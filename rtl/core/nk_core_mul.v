// ============================================================================
// nk_core_mul.v : iterative 64x64 multiplier, 16 bits per step
// ============================================================================

module nk_core_mul (
    clk_i,
    rst_ni,
    start_i,
    kill_i,
    ack_i,
    fn_i,
    word_i,
    a_i,
    b_i,
    busy_o,
    done_o,
    result_o
);

  // ---------------------------------------------------------------- functions
  localparam [1:0] FN_MUL = 2'b00;
  localparam [1:0] FN_MULH = 2'b01;
  localparam [1:0] FN_MULHSU = 2'b10;

  // ---------------------------------------------------------------- geometry
  localparam DIGIT_W = 16;
  localparam PROD_W = 64 + DIGIT_W + 1;
  localparam ACC_W = PROD_W - DIGIT_W;
  localparam [1:0] LAST_D = 2'd3;
  localparam [1:0] LAST_W = 2'd1;

  // ---------------------------------------------------------------- states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ITER = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire start_i;
  input wire kill_i;
  input wire ack_i;
  input wire [1:0] fn_i;
  input wire word_i;
  input wire [63:0] a_i;
  input wire [63:0] b_i;
  output wire busy_o;
  output wire done_o;
  output reg [63:0] result_o;

  reg [      1:0] state_q;
  reg [      1:0] count_q;
  reg [     63:0] a_q;
  reg [     63:0] b_q;
  reg [      1:0] fn_q;
  reg             word_q;
  reg [ACC_W-1:0] acc_sum_q;
  reg [ACC_W-1:0] acc_carry_q;
  reg             acc_cin_q;
  reg [     63:0] low_q;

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

  // ---------------------------------------------------------------- one step
  // The accumulator holds the product so far above the bits already
  // retired, in carry-save form. A step adds a_q times one 16-bit digit of
  // b_q and retires the lowest 16 bits through a short adder; its carry
  // enters the next step in a free bit of row 1.
  wire    [DIGIT_W-1:0] digit = b_q[count_q*DIGIT_W+:DIGIT_W];
  reg     [ PROD_W-1:0] rows                                  [0:17];
  integer               row;

  always @(*) begin
    for (row = 0; row < DIGIT_W; row = row + 1) begin
      rows[row] = digit[row] ? ({{(PROD_W - 64) {1'b0}}, a_q} << row) : {PROD_W{1'b0}};
    end
    rows[1][0] = acc_cin_q;
    rows[16]   = {{(PROD_W - ACC_W) {1'b0}}, acc_sum_q};
    rows[17]   = {{(PROD_W - ACC_W) {1'b0}}, acc_carry_q};
  end

  // Eighteen rows to two in six levels
  wire [PROD_W-1:0] l1[0:11];
  wire [PROD_W-1:0] l2[0:7];
  wire [PROD_W-1:0] l3[0:5];
  wire [PROD_W-1:0] l4[0:3];
  wire [PROD_W-1:0] l5[0:2];
  wire [PROD_W-1:0] tree_sum;
  wire [PROD_W-1:0] tree_carry;

  genvar g;
  generate
    for (g = 0; g < 6; g = g + 1) begin : g_level1
      assign l1[2*g]   = csa_sum(rows[3*g], rows[3*g+1], rows[3*g+2]);
      assign l1[2*g+1] = csa_carry(rows[3*g], rows[3*g+1], rows[3*g+2]);
    end
    for (g = 0; g < 4; g = g + 1) begin : g_level2
      assign l2[2*g]   = csa_sum(l1[3*g], l1[3*g+1], l1[3*g+2]);
      assign l2[2*g+1] = csa_carry(l1[3*g], l1[3*g+1], l1[3*g+2]);
    end
    for (g = 0; g < 2; g = g + 1) begin : g_level3
      assign l3[2*g]   = csa_sum(l2[3*g], l2[3*g+1], l2[3*g+2]);
      assign l3[2*g+1] = csa_carry(l2[3*g], l2[3*g+1], l2[3*g+2]);
    end
  endgenerate

  assign l3[4] = l2[6];
  assign l3[5] = l2[7];
  assign l4[0] = csa_sum(l3[0], l3[1], l3[2]);
  assign l4[1] = csa_carry(l3[0], l3[1], l3[2]);
  assign l4[2] = csa_sum(l3[3], l3[4], l3[5]);
  assign l4[3] = csa_carry(l3[3], l3[4], l3[5]);
  assign l5[0] = csa_sum(l4[0], l4[1], l4[2]);
  assign l5[1] = csa_carry(l4[0], l4[1], l4[2]);
  assign l5[2] = l4[3];
  assign tree_sum = csa_sum(l5[0], l5[1], l5[2]);
  assign tree_carry = csa_carry(l5[0], l5[1], l5[2]);

  wire [DIGIT_W:0] retire = {1'b0, tree_sum[DIGIT_W-1:0]} + {1'b0, tree_carry[DIGIT_W-1:0]};

  // ---------------------------------------------------------------- state
  wire             last = (count_q == (word_q ? LAST_W : LAST_D));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      count_q     <= 2'd0;
      a_q         <= 64'd0;
      b_q         <= 64'd0;
      fn_q        <= FN_MUL;
      word_q      <= 1'b0;
      acc_sum_q   <= {ACC_W{1'b0}};
      acc_carry_q <= {ACC_W{1'b0}};
      acc_cin_q   <= 1'b0;
      low_q       <= 64'd0;
    end else if (kill_i) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q     <= ST_ITER;
            count_q     <= 2'd0;
            a_q         <= a_i;
            b_q         <= b_i;
            fn_q        <= fn_i;
            word_q      <= word_i;
            acc_sum_q   <= {ACC_W{1'b0}};
            acc_carry_q <= {ACC_W{1'b0}};
            acc_cin_q   <= 1'b0;
          end
        end

        ST_ITER: begin
          acc_sum_q   <= tree_sum[PROD_W-1:DIGIT_W];
          acc_carry_q <= tree_carry[PROD_W-1:DIGIT_W];
          acc_cin_q   <= retire[DIGIT_W];
          low_q       <= {retire[DIGIT_W-1:0], low_q[63:DIGIT_W]};
          count_q     <= count_q + 2'd1;
          if (last) begin
            state_q <= ST_DONE;
          end
        end

        default: begin
          if (ack_i) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- upper half
  // The upper half is the accumulator minus the signed corrections, each
  // added as its complement plus one in a free carry bit.
  wire a_signed = (fn_q == FN_MULH) || (fn_q == FN_MULHSU);
  wire b_signed = (fn_q == FN_MULH);
  wire [63:0] corr_a = (a_signed && a_q[63]) ? b_q : 64'd0;
  wire [63:0] corr_b = (b_signed && b_q[63]) ? a_q : 64'd0;
  wire [63:0] high_sum1 = acc_sum_q[63:0] ^ acc_carry_q[63:0] ^ ~corr_a;
  wire [63:0] high_carry1 = {
    ((acc_sum_q[62:0] & acc_carry_q[62:0]) | (acc_sum_q[62:0] & ~corr_a[62:0])
      | (acc_carry_q[62:0] & ~corr_a[62:0])),
    1'b1
  };
  wire [63:0] high_sum2 = high_sum1 ^ high_carry1 ^ ~corr_b;
  wire [63:0] high_carry2 = {
    ((high_sum1[62:0] & high_carry1[62:0]) | (high_sum1[62:0] & ~corr_b[62:0])
      | (high_carry1[62:0] & ~corr_b[62:0])),
    1'b1
  };
  wire [63:0] high = high_sum2 + high_carry2 + {63'd0, acc_cin_q};

  // ---------------------------------------------------------------- result
  always @(*) begin
    if (word_q) begin
      result_o = {{32{low_q[63]}}, low_q[63:32]};
    end else if (fn_q == FN_MUL) begin
      result_o = low_q;
    end else begin
      result_o = high;
    end
  end

  assign busy_o = (state_q != ST_IDLE);
  assign done_o = (state_q == ST_DONE);

endmodule

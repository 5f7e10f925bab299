// ============================================================================
// nk_core_muldiv.v : iterative multiplier and divider
// ============================================================================

module nk_core_muldiv (
    clk_i,
    rst_ni,
    start_i,
    kill_i,
    ack_i,
    div_i,
    fn_i,
    word_i,
    a_i,
    b_i,
    busy_o,
    done_o,
    result_o
);

  // ---------------------------------------------------------------- functions
  // fn is funct3[1:0]: MUL, MULH, MULHSU, MULHU and DIV, DIVU, REM, REMU
  localparam [1:0] FN_MUL = 2'b00;
  localparam [1:0] FN_MULH = 2'b01;
  localparam [1:0] FN_MULHSU = 2'b10;

  // ---------------------------------------------------------------- geometry
  localparam DIGIT_W = 16;
  localparam PROD_W = 64 + DIGIT_W + 1;
  localparam ACC_W = PROD_W - DIGIT_W;
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] LAST_MUL = 6'd3;
  localparam [COUNT_W-1:0] LAST_MULW = 6'd1;
  localparam [COUNT_W-1:0] LAST_DIV = 6'd63;
  localparam [COUNT_W-1:0] LAST_DIVW = 6'd31;

  // ---------------------------------------------------------------- states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ITER = 2'd1;
  localparam [1:0] ST_DONE = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire start_i;
  input wire kill_i;
  input wire ack_i;
  input wire div_i;
  input wire [1:0] fn_i;
  input wire word_i;
  input wire [63:0] a_i;
  input wire [63:0] b_i;
  output wire busy_o;
  output wire done_o;
  output reg [63:0] result_o;

  // A multiply keeps its operands in a_q and b_q, the accumulator in
  // acc_sum_q and acc_carry_q and the retired low bits in low_q. A divide
  // keeps the divisor in a_q, the partial remainder in acc_sum_q and the
  // dividend in low_q, which fills with quotient bits from the right.
  reg [        1:0] state_q;
  reg [COUNT_W-1:0] count_q;
  reg               div_q;
  reg [        1:0] fn_q;
  reg               word_q;
  reg               negate_q;
  reg               zero_q;
  reg [       63:0] a_q;
  reg [       63:0] b_q;
  reg [  ACC_W-1:0] acc_sum_q;
  reg [  ACC_W-1:0] acc_carry_q;
  reg               acc_cin_q;
  reg [       63:0] low_q;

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

  // ---------------------------------------------------------------- multiply step
  // A step adds a_q times one 16-bit digit of b_q to the accumulator and
  // retires the lowest 16 bits through a short adder; its carry enters the
  // next step in a free bit of row 1.
  wire    [DIGIT_W-1:0] digit = b_q[count_q[1:0]*DIGIT_W+:DIGIT_W];
  reg     [ PROD_W-1:0] rows                                       [0:17];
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
  wire [PROD_W-1:0] level1[0:11];
  wire [PROD_W-1:0] level2[0:7];
  wire [PROD_W-1:0] level3[0:5];
  wire [PROD_W-1:0] level4[0:3];
  wire [PROD_W-1:0] level5[0:2];
  wire [PROD_W-1:0] tree_sum;
  wire [PROD_W-1:0] tree_carry;

  genvar g;
  generate
    for (g = 0; g < 6; g = g + 1) begin : g_level1
      assign level1[2*g]   = csa_sum(rows[3*g], rows[3*g+1], rows[3*g+2]);
      assign level1[2*g+1] = csa_carry(rows[3*g], rows[3*g+1], rows[3*g+2]);
    end
    for (g = 0; g < 4; g = g + 1) begin : g_level2
      assign level2[2*g]   = csa_sum(level1[3*g], level1[3*g+1], level1[3*g+2]);
      assign level2[2*g+1] = csa_carry(level1[3*g], level1[3*g+1], level1[3*g+2]);
    end
    for (g = 0; g < 2; g = g + 1) begin : g_level3
      assign level3[2*g]   = csa_sum(level2[3*g], level2[3*g+1], level2[3*g+2]);
      assign level3[2*g+1] = csa_carry(level2[3*g], level2[3*g+1], level2[3*g+2]);
    end
  endgenerate

  assign level3[4]  = level2[6];
  assign level3[5]  = level2[7];
  assign level4[0]  = csa_sum(level3[0], level3[1], level3[2]);
  assign level4[1]  = csa_carry(level3[0], level3[1], level3[2]);
  assign level4[2]  = csa_sum(level3[3], level3[4], level3[5]);
  assign level4[3]  = csa_carry(level3[3], level3[4], level3[5]);
  assign level5[0]  = csa_sum(level4[0], level4[1], level4[2]);
  assign level5[1]  = csa_carry(level4[0], level4[1], level4[2]);
  assign level5[2]  = level4[3];
  assign tree_sum   = csa_sum(level5[0], level5[1], level5[2]);
  assign tree_carry = csa_carry(level5[0], level5[1], level5[2]);

  wire [DIGIT_W:0] retire = {1'b0, tree_sum[DIGIT_W-1:0]} + {1'b0, tree_carry[DIGIT_W-1:0]};

  // ---------------------------------------------------------------- divide step
  // Restoring division of magnitudes, one quotient bit per step
  wire [64:0] shifted = {acc_sum_q[63:0], low_q[63]};
  wire [65:0] diff = {1'b0, shifted} - {2'b00, a_q};
  wire quot_bit = !diff[65];

  // ---------------------------------------------------------------- operands
  wire div_signed = !fn_i[0];
  wire [63:0] a_ext = (word_i && div_i) ? {{32{div_signed && a_i[31]}}, a_i[31:0]} : a_i;
  wire [63:0] b_ext = (word_i && div_i) ? {{32{div_signed && b_i[31]}}, b_i[31:0]} : b_i;
  wire a_neg = div_signed && a_ext[63];
  wire b_neg = div_signed && b_ext[63];
  wire [63:0] a_mag = a_neg ? (~a_ext + 64'd1) : a_ext;
  wire [63:0] b_mag = b_neg ? (~b_ext + 64'd1) : b_ext;

  // ---------------------------------------------------------------- state
  wire [COUNT_W-1:0] last = div_q ? (word_q ? LAST_DIVW : LAST_DIV) : (word_q ? LAST_MULW : LAST_MUL);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ST_IDLE;
      count_q  <= {COUNT_W{1'b0}};
      div_q    <= 1'b0;
      fn_q     <= FN_MUL;
      word_q   <= 1'b0;
      negate_q <= 1'b0;
      zero_q   <= 1'b0;
    end else if (kill_i) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            count_q  <= {COUNT_W{1'b0}};
            div_q    <= div_i;
            fn_q     <= fn_i;
            word_q   <= word_i;
            negate_q <= fn_i[1] ? a_neg : (a_neg ^ b_neg);
            zero_q   <= div_i && (b_ext == 64'd0);
            // A divide by zero needs no steps
            state_q  <= (div_i && (b_ext == 64'd0)) ? ST_DONE : ST_ITER;
          end
        end

        ST_ITER: begin
          count_q <= count_q + 1'b1;
          if (count_q == last) begin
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

  // ---------------------------------------------------------------- operand and accumulator registers
  // These hold data only and are loaded at every start, so they are not
  // reset. A divide by zero keeps the dividend in a_q for the remainder.
  always @(posedge clk_i) begin
    if ((state_q == ST_IDLE) && start_i) begin
      acc_sum_q   <= {ACC_W{1'b0}};
      acc_carry_q <= {ACC_W{1'b0}};
      acc_cin_q   <= 1'b0;
      b_q         <= b_i;
      if (!div_i) begin
        a_q <= a_i;
      end else if (b_ext == 64'd0) begin
        a_q <= a_ext;
      end else begin
        a_q   <= b_mag;
        low_q <= word_i ? {a_mag[31:0], 32'd0} : a_mag;
      end
    end else if (state_q == ST_ITER) begin
      if (div_q) begin
        acc_sum_q <= quot_bit ? diff[64:0] : shifted;
        low_q     <= {low_q[62:0], quot_bit};
      end else begin
        acc_sum_q   <= tree_sum[PROD_W-1:DIGIT_W];
        acc_carry_q <= tree_carry[PROD_W-1:DIGIT_W];
        acc_cin_q   <= retire[DIGIT_W];
        low_q       <= {retire[DIGIT_W-1:0], low_q[63:DIGIT_W]};
      end
    end
  end

  // ---------------------------------------------------------------- upper half of a product
  // The accumulator minus the signed corrections, each added as its
  // complement plus one in a free carry bit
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

  // ---------------------------------------------------------------- quotient and remainder
  wire [63:0] magnitude = fn_q[1] ? acc_sum_q[63:0] : (word_q ? {32'd0, low_q[31:0]} : low_q);
  wire [63:0] signed_result = negate_q ? (~magnitude + 64'd1) : magnitude;
  wire [63:0] div_result = zero_q ? (fn_q[1] ? a_q : {64{1'b1}}) : signed_result;

  // ---------------------------------------------------------------- result
  always @(*) begin
    if (div_q) begin
      result_o = word_q ? {{32{div_result[31]}}, div_result[31:0]} : div_result;
    end else if (word_q) begin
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

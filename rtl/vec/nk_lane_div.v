// ============================================================================
// nk_lane_div.v : SIMD restoring divider, one quotient bit per cycle
// ============================================================================

module nk_lane_div (
    clk_i,
    rst_ni,
    start_i,
    op_i,
    sew_i,
    dividend_i,
    divisor_i,
    old_i,
    keep_i,
    vd_i,
    busy_o,
    done_o,
    word_o,
    vd_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire start_i;
  input wire [NK_LN_OP_W-1:0] op_i;
  input wire [NK_SEW_W-1:0] sew_i;
  input wire [63:0] dividend_i;
  input wire [63:0] divisor_i;
  input wire [63:0] old_i;
  input wire [63:0] keep_i;
  input wire [NK_VRF_ADDR_W-1:0] vd_i;
  output wire busy_o;
  output reg done_o;
  output reg [63:0] word_o;
  output reg [NK_VRF_ADDR_W-1:0] vd_o;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ITER = 2'd1;
  localparam [1:0] ST_POST = 2'd2;

  // ---------------------------------------------------------------- element helpers
  function automatic [7:0] msbs;
    input [63:0] value;
    input [1:0] width;
    integer idx;
    begin
      msbs = 8'd0;
      for (idx = 0; idx < 8; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  msbs[idx] = value[8*idx+7];
          NK_SEW_16: if (idx < 4) msbs[idx] = value[16*idx+15];
          NK_SEW_32: if (idx < 2) msbs[idx] = value[32*idx+31];
          default:   if (idx < 1) msbs[idx] = value[63];
        endcase
      end
    end
  endfunction

  function automatic [63:0] spread;
    input [7:0] bits;
    input [1:0] width;
    integer idx;
    begin
      spread = 0;
      for (idx = 0; idx < 8; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  spread[8*idx+:8] = {8{bits[idx]}};
          NK_SEW_16: spread[8*idx+:8] = {8{bits[idx>>1]}};
          NK_SEW_32: spread[8*idx+:8] = {8{bits[idx>>2]}};
          default:   spread[8*idx+:8] = {8{bits[0]}};
        endcase
      end
    end
  endfunction

  // Shifts every element left by one and puts bits[k] into the LSB of element k.
  function automatic [63:0] shift_in;
    input [63:0] value;
    input [7:0] bits;
    input [1:0] width;
    integer idx;
    begin
      shift_in = value << 1;
      for (idx = 0; idx < 8; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  shift_in[8*idx] = bits[idx];
          NK_SEW_16: if (idx < 4) shift_in[16*idx] = bits[idx];
          NK_SEW_32: if (idx < 2) shift_in[32*idx] = bits[idx];
          default:   if (idx < 1) shift_in[0] = bits[0];
        endcase
      end
    end
  endfunction

  // ---------------------------------------------------------------- state
  reg  [         1:0] state_q;
  reg  [         5:0] count_q;
  reg  [NK_SEW_W-1:0] sew_q;
  reg                 rem_q;
  reg  [        63:0] numerator_q;
  reg  [        63:0] remainder_q;
  reg  [        63:0] denominator_q;
  reg  [         7:0] negate_quotient_q;
  reg  [         7:0] negate_remainder_q;
  reg  [         7:0] divisor_negative_q;
  reg  [         7:0] divisor_zero_q;
  reg  [        63:0] old_q;
  reg  [        63:0] keep_q;

  wire                signed_op = (op_i == NK_ALU_DIV) || (op_i == NK_ALU_REM);
  wire [         7:0] sign_num = signed_op ? msbs(dividend_i, sew_i) : 8'd0;
  wire [         7:0] sign_den = signed_op ? msbs(divisor_i, sew_i) : 8'd0;

  // ---------------------------------------------------------------- shared adder
  // The adder negates the dividend at the start and the quotient or the
  // remainder at the end. A negative divisor is kept as it is, and each step
  // adds it instead of subtracting its magnitude, which gives the same carry.
  reg  [        63:0] add_a;
  reg  [        63:0] add_b;
  reg  [         7:0] add_cin;
  wire [        63:0] add_sum;
  wire [         7:0] add_cout;
  reg  [         1:0] add_sew;
  wire [        63:0] rem_shifted = shift_in(remainder_q, msbs(numerator_q, sew_q), sew_q);
  wire [         7:0] rem_top = msbs(remainder_q, sew_q);
  wire [        63:0] divisor_flip = ~spread(divisor_negative_q, sew_q);

  always @* begin
    add_sew = sew_q;
    add_a   = rem_shifted;
    add_b   = denominator_q ^ divisor_flip;
    add_cin = ~divisor_negative_q;
    case (state_q)
      ST_IDLE: begin
        add_sew = sew_i;
        add_a   = ~dividend_i;
        add_b   = 64'd0;
        add_cin = 8'hff;
      end
      ST_POST: begin
        add_a   = rem_q ? ~remainder_q : ~numerator_q;
        add_b   = 64'd0;
        add_cin = 8'hff;
      end
      default: ;
    endcase
  end

  nk_lane_add u_add (
      .ew_i  (add_sew),
      .a_i   (add_a),
      .b_i   (add_b),
      .cin_i (add_cin),
      .sum_o (add_sum),
      .cout_o(add_cout)
  );

  wire [ 7:0] ge = rem_top | add_cout;
  wire [63:0] ge_mask = spread(ge, sew_q);
  reg  [ 5:0] iterations;

  always @* begin
    case (sew_i)
      NK_SEW_8:  iterations = 6'd7;
      NK_SEW_16: iterations = 6'd15;
      NK_SEW_32: iterations = 6'd31;
      default:   iterations = 6'd63;
    endcase
  end

  // ---------------------------------------------------------------- quotient and remainder
  wire [63:0] quo_final = (spread(
      divisor_zero_q, sew_q
  ) & {64{1'b1}}) | (~spread(
      divisor_zero_q, sew_q
  ) & ((spread(
      negate_quotient_q, sew_q
  ) & add_sum) | (~spread(
      negate_quotient_q, sew_q
  ) & numerator_q)));
  wire [63:0] rem_final = (spread(
      negate_remainder_q, sew_q
  ) & add_sum) | (~spread(
      negate_remainder_q, sew_q
  ) & remainder_q);
  wire [63:0] result = rem_q ? rem_final : quo_final;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      count_q <= 6'd0;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_ITER;
            count_q <= iterations;
          end
        end
        ST_ITER: begin
          if (count_q == 6'd0) begin
            state_q <= ST_POST;
          end
          count_q <= count_q - 6'd1;
        end
        default: begin
          state_q <= ST_IDLE;
          done_o  <= 1'b1;
        end
      endcase
    end
  end

  // Operand registers load at the start, the running quotient and
  // remainder in every step and the result at the end, each behind its own
  // clock gate.
  wire start = (state_q == ST_IDLE) && start_i;
  wire step = (state_q == ST_ITER);
  wire finish = (state_q == ST_POST);
  wire clk_start;
  wire clk_step;
  wire clk_finish;

  nk_clk_gate u_start_gate (
      .clk_i(clk_i),
      .en_i (start),
      .clk_o(clk_start)
  );

  nk_clk_gate u_step_gate (
      .clk_i(clk_i),
      .en_i (start || step),
      .clk_o(clk_step)
  );

  nk_clk_gate u_finish_gate (
      .clk_i(clk_i),
      .en_i (finish),
      .clk_o(clk_finish)
  );

  always @(posedge clk_start) begin
    sew_q <= sew_i;
    rem_q <= (op_i == NK_ALU_REMU) || (op_i == NK_ALU_REM);
    denominator_q <= divisor_i;
    divisor_negative_q <= sign_den;
    negate_quotient_q <= sign_num ^ sign_den;
    negate_remainder_q <= sign_num;
    divisor_zero_q <= zero_bits(divisor_i, sew_i);
    old_q <= old_i;
    keep_q <= keep_i;
    vd_o <= vd_i;
  end

  always @(posedge clk_step) begin
    if (step) begin
      numerator_q <= shift_in(numerator_q, ge, sew_q);
      remainder_q <= (ge_mask & add_sum) | (~ge_mask & rem_shifted);
    end else begin
      numerator_q <= (spread(sign_num, sew_i) & add_sum) | (~spread(sign_num, sew_i) & dividend_i);
      remainder_q <= 64'd0;
    end
  end

  always @(posedge clk_finish) begin
    word_o <= (result & keep_q) | (old_q & ~keep_q);
  end

  // ---------------------------------------------------------------- zero divisor detect
  function automatic [7:0] zero_bits;
    input [63:0] value;
    input [1:0] width;
    integer idx;
    begin
      zero_bits = 8'd0;
      for (idx = 0; idx < 8; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  zero_bits[idx] = ~|value[8*idx+:8];
          NK_SEW_16: if (idx < 4) zero_bits[idx] = ~|value[16*idx+:16];
          NK_SEW_32: if (idx < 2) zero_bits[idx] = ~|value[32*idx+:32];
          default:   if (idx < 1) zero_bits[idx] = ~|value;
        endcase
      end
    end
  endfunction


  assign busy_o = (state_q != ST_IDLE);

endmodule

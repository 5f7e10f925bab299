// ============================================================================
// nk_core_div.v : radix-4 iterative divider
// ============================================================================

module nk_core_div (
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

  // ---------------------------------------------------------------- functions and states
  localparam [1:0] FN_DIV = 2'b00;
  localparam [1:0] FN_REM = 2'b10;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PREP = 3'd1;
  localparam [2:0] ST_ITER = 3'd2;
  localparam [2:0] ST_FIX = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] LAST_D = 5'd31;
  localparam [COUNT_W-1:0] LAST_W = 5'd15;
  localparam REM_W = 66;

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
  output wire [63:0] result_o;

  reg [2:0] state_q;
  reg [COUNT_W-1:0] count_q;
  reg [63:0] work_q;
  reg [63:0] divisor_q;
  reg [REM_W-1:0] divisor3_q;
  reg [63:0] rem_q;
  reg neg_q_q;
  reg neg_r_q;
  reg rem_sel_q;
  reg word_q;

  // ---------------------------------------------------------------- operand setup
  wire is_signed = (fn_i == FN_DIV) || (fn_i == FN_REM);
  wire [63:0] a_ext = word_i ? (is_signed ? {{32{a_i[31]}}, a_i[31:0]} : {32'd0, a_i[31:0]}) : a_i;
  wire [63:0] b_ext = word_i ? (is_signed ? {{32{b_i[31]}}, b_i[31:0]} : {32'd0, b_i[31:0]}) : b_i;
  wire a_neg = is_signed && a_ext[63];
  wire b_neg = is_signed && b_ext[63];
  wire b_zero = (b_ext == 64'd0);
  wire [63:0] a_mag = a_neg ? (~a_ext + 64'd1) : a_ext;
  wire [63:0] b_mag = b_neg ? (~b_ext + 64'd1) : b_ext;

  // ---------------------------------------------------------------- radix-4 step
  // work_q starts as the dividend and shifts left two bits a step; the
  // quotient digits fill it from the right, so it ends as the quotient.
  wire [REM_W-1:0] rem_shift = {rem_q, work_q[63:62]};
  wire [REM_W-1:0] d1 = {2'b00, divisor_q};
  wire [REM_W-1:0] d2 = {1'b0, divisor_q, 1'b0};
  wire [REM_W:0] diff3 = {1'b0, rem_shift} - {1'b0, divisor3_q};
  wire [REM_W:0] diff2 = {1'b0, rem_shift} - {1'b0, d2};
  wire [REM_W:0] diff1 = {1'b0, rem_shift} - {1'b0, d1};

  reg [1:0] digit;
  reg [63:0] rem_next;

  always @(*) begin
    if (!diff3[REM_W]) begin
      digit    = 2'd3;
      rem_next = diff3[63:0];
    end else if (!diff2[REM_W]) begin
      digit    = 2'd2;
      rem_next = diff2[63:0];
    end else if (!diff1[REM_W]) begin
      digit    = 2'd1;
      rem_next = diff1[63:0];
    end else begin
      digit    = 2'd0;
      rem_next = rem_shift[63:0];
    end
  end

  // ---------------------------------------------------------------- sign fix
  // A zero divisor needs no case of its own: every digit is 3, so the
  // quotient is all ones and the remainder is the dividend, which takes the
  // dividend's sign back. Only the quotient's sign change is suppressed.
  wire [63:0] picked = rem_sel_q ? rem_q : work_q;
  wire picked_neg = rem_sel_q ? neg_r_q : neg_q_q;
  wire [63:0] raw = picked_neg ? (~picked + 64'd1) : picked;

  // The operand and result registers hold data only and are not reset.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      count_q <= {COUNT_W{1'b0}};
    end else if (kill_i) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_PREP;
          end
        end

        ST_PREP: begin
          count_q <= word_q ? LAST_W : LAST_D;
          state_q <= ST_ITER;
        end

        ST_ITER: begin
          count_q <= count_q - 1'b1;
          if (count_q == {COUNT_W{1'b0}}) begin
            state_q <= ST_FIX;
          end
        end

        ST_FIX: begin
          state_q <= ST_DONE;
        end

        default: begin
          if (ack_i) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk_i) begin
    case (state_q)
      ST_IDLE: begin
        work_q    <= word_i ? {a_mag[31:0], 32'd0} : a_mag;
        divisor_q <= b_mag;
        neg_q_q   <= (a_neg ^ b_neg) && !b_zero;
        neg_r_q   <= a_neg;
        rem_sel_q <= fn_i[1];
        word_q    <= word_i;
        rem_q     <= 64'd0;
      end

      ST_PREP: begin
        divisor3_q <= d1 + d2;
      end

      ST_ITER: begin
        rem_q  <= rem_next;
        work_q <= {work_q[61:0], digit};
      end

      ST_FIX: begin
        work_q <= word_q ? {{32{raw[31]}}, raw[31:0]} : raw;
      end

      default: ;
    endcase
  end

  assign busy_o   = (state_q != ST_IDLE);
  assign done_o   = (state_q == ST_DONE);
  assign result_o = work_q;

endmodule

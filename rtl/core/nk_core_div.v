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
  reg [63:0] dividend_q;
  reg [63:0] divisor_q;
  reg [REM_W-1:0] divisor3_q;
  reg [63:0] quot_q;
  reg [63:0] rem_q;
  reg [63:0] orig_a_q;
  reg neg_q_q;
  reg neg_r_q;
  reg zero_q;
  reg rem_sel_q;
  reg word_q;
  reg [63:0] result_q;

  // ---------------------------------------------------------------- operand setup
  wire is_signed = (fn_i == FN_DIV) || (fn_i == FN_REM);
  wire [63:0] a_ext = word_i ? (is_signed ? {{32{a_i[31]}}, a_i[31:0]} : {32'd0, a_i[31:0]}) : a_i;
  wire [63:0] b_ext = word_i ? (is_signed ? {{32{b_i[31]}}, b_i[31:0]} : {32'd0, b_i[31:0]}) : b_i;
  wire a_neg = is_signed && a_ext[63];
  wire b_neg = is_signed && b_ext[63];
  wire [63:0] a_mag = a_neg ? (~a_ext + 64'd1) : a_ext;
  wire [63:0] b_mag = b_neg ? (~b_ext + 64'd1) : b_ext;

  // ---------------------------------------------------------------- radix-4 step
  wire [REM_W-1:0] rem_shift = {rem_q, dividend_q[63:62]};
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
  wire [63:0] quot_fix = neg_q_q ? (~quot_q + 64'd1) : quot_q;
  wire [63:0] rem_fix = neg_r_q ? (~rem_q + 64'd1) : rem_q;
  wire [63:0] raw = zero_q ? (rem_sel_q ? orig_a_q : {64{1'b1}}) : (rem_sel_q ? rem_fix : quot_fix);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_IDLE;
      count_q    <= {COUNT_W{1'b0}};
      dividend_q <= 64'd0;
      divisor_q  <= 64'd0;
      divisor3_q <= {REM_W{1'b0}};
      quot_q     <= 64'd0;
      rem_q      <= 64'd0;
      orig_a_q   <= 64'd0;
      neg_q_q    <= 1'b0;
      neg_r_q    <= 1'b0;
      zero_q     <= 1'b0;
      rem_sel_q  <= 1'b0;
      word_q     <= 1'b0;
      result_q   <= 64'd0;
    end else if (kill_i) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q    <= ST_PREP;
            dividend_q <= word_i ? {a_mag[31:0], 32'd0} : a_mag;
            divisor_q  <= b_mag;
            orig_a_q   <= a_ext;
            zero_q     <= (b_ext == 64'd0);
            neg_q_q    <= a_neg ^ b_neg;
            neg_r_q    <= a_neg;
            rem_sel_q  <= fn_i[1];
            word_q     <= word_i;
            quot_q     <= 64'd0;
            rem_q      <= 64'd0;
          end
        end

        ST_PREP: begin
          divisor3_q <= d1 + d2;
          count_q    <= word_q ? LAST_W : LAST_D;
          state_q    <= ST_ITER;
        end

        ST_ITER: begin
          rem_q      <= rem_next;
          quot_q     <= {quot_q[61:0], digit};
          dividend_q <= {dividend_q[61:0], 2'b00};
          count_q    <= count_q - 1'b1;
          if (count_q == {COUNT_W{1'b0}}) begin
            state_q <= ST_FIX;
          end
        end

        ST_FIX: begin
          result_q <= word_q ? {{32{raw[31]}}, raw[31:0]} : raw;
          state_q  <= ST_DONE;
        end

        default: begin
          if (ack_i) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign busy_o   = (state_q != ST_IDLE);
  assign done_o   = (state_q == ST_DONE);
  assign result_o = result_q;

endmodule

// ============================================================================
// nk_core_mul.v : three-stage 64x64 Booth radix-4 Dadda multiplier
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

  input wire clk_i;
  input wire s1_en_i;
  input wire s2_en_i;
  input wire [1:0] fn_i;
  input wire word_i;
  input wire [63:0] a_i;
  input wire [63:0] b_i;
  output reg [63:0] result_o;

  // ---------------------------------------------------------------- partial products
  // A partial product P = d x a is written as its low 66 bits with the sign
  // bit inverted, and the sign extension of every row becomes one constant.
  // Its ones are folded into the rows: a 1 just above each inverted sign,
  // and {~s, s, s} on top of row 0. A negative digit complements the row,
  // and its +1 enters the next row in a bit below that row's first product
  // bit. The last digit is never negative, because b is extended with copies
  // of its own sign.
  wire a_signed = (fn_i == FN_MULH) || (fn_i == FN_MULHSU);
  wire b_signed = (fn_i == FN_MULH);
  wire [64:0] a_ext = {a_signed && a_i[63], a_i};
  wire [66:0] b_code = {{2{b_signed && b_i[63]}}, b_i, 1'b0};

  reg [PROD_W*DIGITS-1:0] partial;
  reg [PP_W-1:0] magnitude;
  reg [PP_W-1:0] product;
  reg [2:0] triplet;
  reg one;
  reg two;
  reg negative;
  reg carry_in;
  integer digit;

  always @(*) begin
    carry_in = 1'b0;
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      triplet = b_code[2*digit+:3];
      one = triplet[1] ^ triplet[0];
      two = (triplet == 3'b011) || (triplet == 3'b100);
      magnitude = ({{2{a_ext[64]}}, a_ext} & {PP_W{one}}) |
                  ({a_ext[64], a_ext, 1'b0} & {PP_W{two}});
      negative = triplet[2] && (triplet != 3'b111);
      product = magnitude ^ {PP_W{negative}};
      if (digit == 0) begin
        partial[PROD_W*digit+:PROD_W] = {
          {(PROD_W - PP_W - 2) {1'b0}}, !product[PP_W-1], product[PP_W-1], product
        };
      end else begin
        partial[PROD_W*digit+:PROD_W] = {
          {(PROD_W - PP_W - 1) {1'b0}}, 1'b1, !product[PP_W-1], product[PP_W-2:0]
        } << (2 * digit);
        partial[PROD_W*digit+2*digit-2] = carry_in;
      end
      carry_in = negative;
    end
  end

  // ---------------------------------------------------------------- Dadda tree plan
  // Column heights, full and half adders and bit offsets of every stage of
  // the tree, worked out at elaboration. Stage s reduces every column to
  // stage_target(s) bits. The bits of one stage sit in one vector, column
  // after column.
  localparam STAGES = 8;
  localparam FIELD_W = 32;
  localparam PLAN_W = FIELD_W * PROD_W * (STAGES + 1);

  localparam PLAN_HEIGHT = 0;
  localparam PLAN_FULL = 1;
  localparam PLAN_HALF = 2;
  localparam PLAN_OFFSET = 3;

  function integer stage_target;
    input integer step;
    begin
      case (step)
        0:       stage_target = 28;
        1:       stage_target = 19;
        2:       stage_target = 13;
        3:       stage_target = 9;
        4:       stage_target = 6;
        5:       stage_target = 4;
        6:       stage_target = 3;
        default: stage_target = 2;
      endcase
    end
  endfunction

  // Bits of a row that are not constant zero
  function integer row_bit;
    input integer row;
    input integer place;
    begin
      if (row == 0) begin
        row_bit = (place <= PP_W + 1) ? 1 : 0;
      end else begin
        row_bit = ((place == 2 * row - 2) || ((place >= 2 * row) && (place <= 2 * row + PP_W)))
                  ? 1 : 0;
      end
    end
  endfunction

  // Slot of a row's bit among the bits of its column
  function integer row_slot;
    input integer row;
    input integer place;
    integer other;
    begin
      row_slot = 0;
      for (other = 0; other < row; other = other + 1) begin
        row_slot = row_slot + row_bit(other, place);
      end
    end
  endfunction

  function [PLAN_W-1:0] tree_plan;
    input integer kind;
    reg [FIELD_W*PROD_W-1:0] height;
    integer step;
    integer place;
    integer row;
    integer count;
    integer carry;
    integer excess;
    integer full;
    integer half;
    integer offset;
    begin
      tree_plan = 0;
      for (place = 0; place < PROD_W; place = place + 1) begin
        count = 0;
        for (row = 0; row < DIGITS; row = row + 1) begin
          count = count + row_bit(row, place);
        end
        height[FIELD_W*place+:FIELD_W] = count;
      end

      for (step = 0; step <= STAGES; step = step + 1) begin
        carry  = 0;
        offset = 0;
        for (place = 0; place < PROD_W; place = place + 1) begin
          count  = height[FIELD_W*place+:FIELD_W];
          excess = count + carry - stage_target(step);
          full   = (step < STAGES && excess > 0) ? excess >> 1 : 0;
          half   = (step < STAGES && excess > 0) ? excess & 1 : 0;
          case (kind)
            PLAN_HEIGHT: tree_plan[FIELD_W*(step*PROD_W+place)+:FIELD_W] = count;
            PLAN_FULL:   tree_plan[FIELD_W*(step*PROD_W+place)+:FIELD_W] = full;
            PLAN_HALF:   tree_plan[FIELD_W*(step*PROD_W+place)+:FIELD_W] = half;
            default:     tree_plan[FIELD_W*(step*PROD_W+place)+:FIELD_W] = offset;
          endcase
          offset = offset + count;
          count = count - 2 * full - half + carry;
          height[FIELD_W*place+:FIELD_W] = count;
          carry = full + half;
        end
      end
    end
  endfunction

  localparam [PLAN_W-1:0] HEIGHTS = tree_plan(PLAN_HEIGHT);
  localparam [PLAN_W-1:0] FULLS = tree_plan(PLAN_FULL);
  localparam [PLAN_W-1:0] HALVES = tree_plan(PLAN_HALF);
  localparam [PLAN_W-1:0] OFFSETS = tree_plan(PLAN_OFFSET);

  // ---------------------------------------------------------------- Dadda tree
  wire [PROD_W-1:0] tree_sum;
  wire [PROD_W-1:0] tree_carry;

  genvar stage;
  genvar column;
  genvar index;
  generate
    for (stage = 0; stage <= STAGES; stage = stage + 1) begin : g_stage
      localparam integer LAST = FIELD_W * (stage * PROD_W + PROD_W - 1);
      localparam integer TOTAL = OFFSETS[LAST+:FIELD_W] + HEIGHTS[LAST+:FIELD_W];
      wire [TOTAL-1:0] bits;

      for (column = 0; column < PROD_W; column = column + 1) begin : g_column
        localparam integer FIELD = FIELD_W * (stage * PROD_W + column);
        localparam integer HEIGHT = HEIGHTS[FIELD+:FIELD_W];
        localparam integer OFFSET = OFFSETS[FIELD+:FIELD_W];

        if (stage == 0) begin : g_rows
          // The rows that reach this column, in row order
          for (index = 0; index < DIGITS; index = index + 1) begin : g_row
            if (row_bit(index, column) != 0) begin : g_bit
              localparam integer SLOT = row_slot(index, column);
              assign bits[OFFSET+SLOT] = partial[PROD_W*index+column];
            end
          end
        end else begin : g_reduce
          localparam integer PREV = FIELD_W * ((stage - 1) * PROD_W + column);
          localparam integer LOW_COLUMN = (column == 0) ? 0 : column - 1;
          localparam integer PREV_LOW = FIELD_W * ((stage - 1) * PROD_W + LOW_COLUMN);
          localparam integer IN_HEIGHT = HEIGHTS[PREV+:FIELD_W];
          localparam integer IN_OFFSET = OFFSETS[PREV+:FIELD_W];
          localparam integer FULL_ADDERS = FULLS[PREV+:FIELD_W];
          localparam integer HALF_ADDERS = HALVES[PREV+:FIELD_W];
          localparam integer KEEP = IN_HEIGHT - 3 * FULL_ADDERS - 2 * HALF_ADDERS;
          localparam integer OWN = FULL_ADDERS + HALF_ADDERS + KEEP;
          localparam integer LOW_FULL_ADDERS = (column == 0) ? 0 : FULLS[PREV_LOW+:FIELD_W];
          localparam integer LOW_HALF_ADDERS = (column == 0) ? 0 : HALVES[PREV_LOW+:FIELD_W];
          localparam integer LOW_OFFSET = (column == 0) ? 0 : OFFSETS[PREV_LOW+:FIELD_W];

          // Sums of this column, bits passed on, then carries from below.
          // A full adder's carry shares the first XOR of its sum, which
          // maps to fewer cells than the three-term majority.
          for (index = 0; index < FULL_ADDERS; index = index + 1) begin : g_full
            wire [2:0] inputs = g_stage[stage-1].bits[IN_OFFSET+3*index+:3];
            assign bits[OFFSET+index] = ^inputs;
          end
          for (index = 0; index < HALF_ADDERS; index = index + 1) begin : g_half
            wire [1:0] inputs = g_stage[stage-1].bits[IN_OFFSET+3*FULL_ADDERS+2*index+:2];
            assign bits[OFFSET+FULL_ADDERS+index] = ^inputs;
          end
          for (index = 0; index < KEEP; index = index + 1) begin : g_keep
            assign bits[OFFSET+FULL_ADDERS+HALF_ADDERS+index] =
                g_stage[stage-1].bits[IN_OFFSET+3*FULL_ADDERS+2*HALF_ADDERS+index];
          end
          for (index = 0; index < LOW_FULL_ADDERS; index = index + 1) begin : g_full_carry
            wire [2:0] inputs = g_stage[stage-1].bits[LOW_OFFSET+3*index+:3];
            wire partial_sum = inputs[0] ^ inputs[1];
            assign bits[OFFSET+OWN+index] = (inputs[0] & inputs[1]) | (inputs[2] & partial_sum);
          end
          for (index = 0; index < LOW_HALF_ADDERS; index = index + 1) begin : g_half_carry
            wire [1:0] inputs = g_stage[stage-1].bits[LOW_OFFSET+3*LOW_FULL_ADDERS+2*index+:2];
            assign bits[OFFSET+OWN+LOW_FULL_ADDERS+index] = &inputs;
          end
        end

        if (stage == STAGES) begin : g_out
          if (HEIGHT > 0) begin : g_sum
            assign tree_sum[column] = bits[OFFSET];
          end else begin : g_no_sum
            assign tree_sum[column] = 1'b0;
          end
          if (HEIGHT > 1) begin : g_carry
            assign tree_carry[column] = bits[OFFSET+1];
          end else begin : g_no_carry
            assign tree_carry[column] = 1'b0;
          end
        end
      end
    end
  endgenerate

  // The stage registers hold data that travels with the instruction in MEM
  // and WB, so they are not reset. Each stage loads through a clock gate.
  wire clk_s2;
  wire clk_s3;

  nk_clk_gate u_s2_gate (
      .clk_i(clk_i),
      .en_i (s1_en_i),
      .clk_o(clk_s2)
  );

  nk_clk_gate u_s3_gate (
      .clk_i(clk_i),
      .en_i (s2_en_i),
      .clk_o(clk_s3)
  );

  reg [PROD_W-1:0] s2_sum_q;
  reg [PROD_W-1:0] s2_carry_q;
  reg [1:0] s2_fn_q;
  reg s2_word_q;

  always @(posedge clk_s2) begin
    s2_sum_q   <= tree_sum;
    s2_carry_q <= tree_carry;
    s2_fn_q    <= fn_i;
    s2_word_q  <= word_i;
  end

  // ---------------------------------------------------------------- stage 2: lower half
  wire [HALF:0] low_sum = {1'b0, s2_sum_q[HALF-1:0]} + {1'b0, s2_carry_q[HALF-1:0]};

  reg [HALF-1:0] s3_low_q;
  reg s3_cin_q;
  reg [HALF-1:0] s3_sum_q;
  reg [HALF-1:0] s3_carry_q;
  reg [1:0] s3_fn_q;
  reg s3_word_q;

  always @(posedge clk_s3) begin
    s3_low_q   <= low_sum[HALF-1:0];
    s3_cin_q   <= low_sum[HALF];
    s3_sum_q   <= s2_sum_q[PROD_W-1:HALF];
    s3_carry_q <= s2_carry_q[PROD_W-1:HALF];
    s3_fn_q    <= s2_fn_q;
    s3_word_q  <= s2_word_q;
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

// ============================================================================
// nk_core_alu.v : integer ALU and branch comparator
// ============================================================================

module nk_core_alu (
    fn_i,
    alt_i,
    word_i,
    a_i,
    b_i,
    result_o,
    cmp_a_i,
    cmp_b_i,
    cmp_fn_i,
    cmp_taken_o
);

  // ---------------------------------------------------------------- functions
  localparam [2:0] FN_ADD = 3'b000;
  localparam [2:0] FN_SLL = 3'b001;
  localparam [2:0] FN_SLT = 3'b010;
  localparam [2:0] FN_SLTU = 3'b011;
  localparam [2:0] FN_XOR = 3'b100;
  localparam [2:0] FN_SR = 3'b101;
  localparam [2:0] FN_OR = 3'b110;
  localparam [2:0] FN_AND = 3'b111;

  localparam [2:0] BR_EQ = 3'b000;
  localparam [2:0] BR_NE = 3'b001;
  localparam [2:0] BR_LT = 3'b100;
  localparam [2:0] BR_GE = 3'b101;
  localparam [2:0] BR_LTU = 3'b110;
  localparam [2:0] BR_GEU = 3'b111;

  input wire [2:0] fn_i;
  input wire alt_i;
  input wire word_i;
  input wire [63:0] a_i;
  input wire [63:0] b_i;
  output reg [63:0] result_o;
  input wire [63:0] cmp_a_i;
  input wire [63:0] cmp_b_i;
  input wire [2:0] cmp_fn_i;
  output reg cmp_taken_o;

  // ---------------------------------------------------------------- adder and compares
  // A signed compare of operands with equal signs is the unsigned one.
  wire [63:0] b_add = alt_i ? ~b_i : b_i;
  wire [63:0] sum = a_i + b_add + {63'd0, alt_i};
  wire        lt_u = (a_i < b_i);
  wire        lt_s = (a_i[63] != b_i[63]) ? a_i[63] : lt_u;

  // ---------------------------------------------------------------- shifts
  // One arithmetic right shifter serves all three shifts. A left shift
  // reverses its operand on the way in and the result on the way out.
  function [63:0] reverse;
    input [63:0] value;
    integer bit_index;
    begin
      reverse = 64'd0;
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        reverse[bit_index] = value[63-bit_index];
      end
    end
  endfunction

  wire [ 5:0] shamt = word_i ? {1'b0, b_i[4:0]} : b_i[5:0];
  wire [63:0] sr_in = word_i ? (alt_i ? {{32{a_i[31]}}, a_i[31:0]} : {32'd0, a_i[31:0]}) : a_i;
  wire        shift_left = (fn_i == FN_SLL);
  wire [63:0] shift_in = shift_left ? reverse(a_i) : sr_in;
  wire        fill = !shift_left && alt_i && sr_in[63];
  wire [63:0] fill_mask = ~({64{1'b1}} >> shamt);
  wire [63:0] shifted = (shift_in >> shamt) | (fill_mask & {64{fill}});
  wire [63:0] sll_out = reverse(shifted);
  wire [63:0] sr_out = shifted;

  reg  [63:0] raw;

  always @(*) begin
    case (fn_i)
      FN_ADD:  raw = sum;
      FN_SLL:  raw = sll_out;
      FN_SLT:  raw = {63'd0, lt_s};
      FN_SLTU: raw = {63'd0, lt_u};
      FN_XOR:  raw = a_i ^ b_i;
      FN_SR:   raw = sr_out;
      FN_OR:   raw = a_i | b_i;
      FN_AND:  raw = a_i & b_i;
      default: raw = sum;
    endcase
    result_o = word_i ? {{32{raw[31]}}, raw[31:0]} : raw;
  end

  // ---------------------------------------------------------------- branch condition
  wire br_eq = (cmp_a_i == cmp_b_i);
  wire br_ltu = (cmp_a_i < cmp_b_i);
  wire br_lt = (cmp_a_i[63] != cmp_b_i[63]) ? cmp_a_i[63] : br_ltu;

  always @(*) begin
    case (cmp_fn_i)
      BR_EQ:   cmp_taken_o = br_eq;
      BR_NE:   cmp_taken_o = !br_eq;
      BR_LT:   cmp_taken_o = br_lt;
      BR_GE:   cmp_taken_o = !br_lt;
      BR_LTU:  cmp_taken_o = br_ltu;
      BR_GEU:  cmp_taken_o = !br_ltu;
      default: cmp_taken_o = 1'b0;
    endcase
  end

endmodule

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
  wire [63:0] b_add = alt_i ? ~b_i : b_i;
  wire [63:0] sum = a_i + b_add + {63'd0, alt_i};
  wire        lt_s = ($signed(a_i) < $signed(b_i));
  wire        lt_u = (a_i < b_i);

  // ---------------------------------------------------------------- shifts
  wire [ 5:0] shamt = word_i ? {1'b0, b_i[4:0]} : b_i[5:0];
  wire [63:0] sr_in = word_i ? (alt_i ? {{32{a_i[31]}}, a_i[31:0]} : {32'd0, a_i[31:0]}) : a_i;
  wire [63:0] sll_out = a_i << shamt;
  wire [63:0] srl_out = sr_in >> shamt;
  wire [63:0] sra_out = $signed(sr_in) >>> shamt;

  reg  [63:0] raw;

  always @(*) begin
    case (fn_i)
      FN_ADD:  raw = sum;
      FN_SLL:  raw = sll_out;
      FN_SLT:  raw = {63'd0, lt_s};
      FN_SLTU: raw = {63'd0, lt_u};
      FN_XOR:  raw = a_i ^ b_i;
      FN_SR:   raw = alt_i ? sra_out : srl_out;
      FN_OR:   raw = a_i | b_i;
      FN_AND:  raw = a_i & b_i;
      default: raw = sum;
    endcase
    result_o = word_i ? {{32{raw[31]}}, raw[31:0]} : raw;
  end

  // ---------------------------------------------------------------- branch condition
  wire br_eq = (cmp_a_i == cmp_b_i);
  wire br_lt = ($signed(cmp_a_i) < $signed(cmp_b_i));
  wire br_ltu = (cmp_a_i < cmp_b_i);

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

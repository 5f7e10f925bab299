// ============================================================================
// nk_smem_amo.v : AMO arithmetic shared by the eight banks
// ============================================================================

module nk_smem_amo (
    amo_i,
    op_i,
    mask_i,
    old_i,
    arg_i,
    result_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"

  localparam HALF_W = NK_WORD_W / 2;

  input wire [NK_BANKS-1:0] amo_i;
  input wire [NK_BANKS*NK_OP_W-1:0] op_i;
  input wire [NK_BANKS*NK_WORD_BYTES-1:0] mask_i;
  input wire [NK_BANKS*NK_WORD_W-1:0] old_i;
  input wire [NK_BANKS*NK_WORD_W-1:0] arg_i;
  output wire [NK_WORD_W-1:0] result_o;

  // ---------------------------------------------------------------- bank select
  // The arbiter grants at most one AMO a cycle, so amo_i is one-hot or zero.
  reg [NK_OP_W-1:0] op;
  reg [NK_WORD_BYTES-1:0] mask;
  reg [NK_WORD_W-1:0] old;
  reg [NK_WORD_W-1:0] arg;

  always @* begin : bank_select
    integer bank;
    op   = {NK_OP_W{1'b0}};
    mask = {NK_WORD_BYTES{1'b0}};
    old  = {NK_WORD_W{1'b0}};
    arg  = {NK_WORD_W{1'b0}};
    for (bank = 0; bank < NK_BANKS; bank = bank + 1) begin
      if (amo_i[bank]) begin
        op   = op | op_i[bank*NK_OP_W+:NK_OP_W];
        mask = mask | mask_i[bank*NK_WORD_BYTES+:NK_WORD_BYTES];
        old  = old | old_i[bank*NK_WORD_W+:NK_WORD_W];
        arg  = arg | arg_i[bank*NK_WORD_W+:NK_WORD_W];
      end
    end
  end

  // ---------------------------------------------------------------- operands
  // 32-bit operands are sign-extended; the extension keeps the unsigned
  // order too, so one 64-bit comparator serves both widths.
  wire narrow = (mask != {NK_WORD_BYTES{1'b1}});
  wire upper = mask[NK_WORD_BYTES/2];
  wire [HALF_W-1:0] old_half = upper ? old[NK_WORD_W-1:HALF_W] : old[HALF_W-1:0];
  wire [HALF_W-1:0] arg_half = upper ? arg[NK_WORD_W-1:HALF_W] : arg[HALF_W-1:0];
  wire [NK_WORD_W-1:0] a = narrow ? {{HALF_W{old_half[HALF_W-1]}}, old_half} : old;
  wire [NK_WORD_W-1:0] b = narrow ? {{HALF_W{arg_half[HALF_W-1]}}, arg_half} : arg;

  // One adder serves AMOADD and, as a - b, the four compares
  wire compare = (op == NK_OP_AMOMIN) || (op == NK_OP_AMOMAX) || (op == NK_OP_AMOMINU)
               || (op == NK_OP_AMOMAXU);
  wire [NK_WORD_W:0] total = {1'b0, a} + {1'b0, compare ? ~b : b} + {{NK_WORD_W{1'b0}}, compare};
  wire lt_unsigned = !total[NK_WORD_W];
  wire lt_signed = (a[NK_WORD_W-1] != b[NK_WORD_W-1]) ? a[NK_WORD_W-1] : total[NK_WORD_W-1];

  reg [NK_WORD_W-1:0] result;
  always @* begin
    case (op)
      NK_OP_AMOADD:  result = total[NK_WORD_W-1:0];
      NK_OP_AMOXOR:  result = a ^ b;
      NK_OP_AMOAND:  result = a & b;
      NK_OP_AMOOR:   result = a | b;
      NK_OP_AMOMIN:  result = lt_signed ? a : b;
      NK_OP_AMOMAX:  result = lt_signed ? b : a;
      NK_OP_AMOMINU: result = lt_unsigned ? a : b;
      NK_OP_AMOMAXU: result = lt_unsigned ? b : a;
      default:       result = b;
    endcase
  end

  // A 32-bit result goes to both halves; the byte mask picks its own
  assign result_o = narrow ? {result[HALF_W-1:0], result[HALF_W-1:0]} : result;

endmodule

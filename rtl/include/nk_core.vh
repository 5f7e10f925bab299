// ============================================================================
// nk_core.vh : core pipeline fields, operand sources and trap causes
// ============================================================================

// ---------------------------------------------------------------- operand sources
localparam [1:0] SRC_RF  = 2'd0;
localparam [1:0] SRC_MEM = 2'd1;
localparam [1:0] SRC_WB  = 2'd2;
localparam [1:0] SRC_LD  = 2'd3;

// ---------------------------------------------------------------- exception causes
localparam [4:0] EXC_INSN_MISALIGN  = 5'd0;
localparam [4:0] EXC_INSN_ACCESS    = 5'd1;
localparam [4:0] EXC_ILLEGAL        = 5'd2;
localparam [4:0] EXC_BREAKPOINT     = 5'd3;
localparam [4:0] EXC_LOAD_MISALIGN  = 5'd4;
localparam [4:0] EXC_LOAD_ACCESS    = 5'd5;
localparam [4:0] EXC_STORE_MISALIGN = 5'd6;
localparam [4:0] EXC_STORE_ACCESS   = 5'd7;
localparam [4:0] EXC_ECALL_U        = 5'd8;
localparam [4:0] EXC_ECALL_M        = 5'd11;

// ---------------------------------------------------------------- AMO function codes
localparam [4:0] AMO_LR   = 5'b00010;
localparam [4:0] AMO_SC   = 5'b00011;
localparam [4:0] AMO_SWAP = 5'b00001;
localparam [4:0] AMO_ADD  = 5'b00000;
localparam [4:0] AMO_XOR  = 5'b00100;
localparam [4:0] AMO_AND  = 5'b01100;
localparam [4:0] AMO_OR   = 5'b01000;
localparam [4:0] AMO_MIN  = 5'b10000;
localparam [4:0] AMO_MAX  = 5'b10100;
localparam [4:0] AMO_MINU = 5'b11000;

// ---------------------------------------------------------------- control word
// Decoded once in ID and carried unchanged through EX, MEM and WB. The kind
// bits are clear for an instruction that traps in ID.
localparam NK_CTL_LOAD       = 0;
localparam NK_CTL_STORE      = 1;
localparam NK_CTL_AMO        = 2;
localparam NK_CTL_AMO_FN_LSB = 3;
localparam NK_CTL_SIZE_LSB   = 8;
localparam NK_CTL_UNSIGNED   = 10;
localparam NK_CTL_CSR        = 11;
localparam NK_CTL_CSR_WRITE  = 12;
localparam NK_CTL_CSR_FN_LSB = 13;
localparam NK_CTL_MRET       = 15;
localparam NK_CTL_WFI        = 16;
localparam NK_CTL_FENCE      = 17;
localparam NK_CTL_FENCE_I    = 18;
localparam NK_CTL_VEC        = 19;
localparam NK_CTL_VEC_MEM    = 20;
localparam NK_CTL_VEC_CFG    = 21;
localparam NK_CTL_VEC_SCALAR = 22;
localparam NK_CTL_MUL        = 23;
localparam NK_CTL_W          = 24;

// ============================================================================
// nk_core_decode.v : RV64IMA_Zicsr and vector instruction decoder
// ============================================================================

module nk_core_decode (
    insn_i,
    priv_m_i,
    vs_on_i,
    tw_i,
    rs1_o,
    rs2_o,
    rd_o,
    use_rs1_o,
    use_rs2_o,
    write_rd_o,
    imm_o,
    alu_fn_o,
    alu_alt_o,
    alu_word_o,
    a_pc_o,
    a_zero_o,
    b_imm_o,
    is_branch_o,
    is_jal_o,
    is_jalr_o,
    is_load_o,
    is_store_o,
    is_amo_o,
    amo_fn_o,
    mem_size_o,
    mem_unsigned_o,
    is_mul_o,
    is_div_o,
    md_fn_o,
    is_csr_o,
    csr_write_o,
    csr_fn_o,
    is_ecall_o,
    is_ebreak_o,
    is_mret_o,
    is_wfi_o,
    is_fence_o,
    is_fence_i_o,
    is_vec_o,
    is_vec_mem_o,
    is_vec_cfg_o,
    is_vec_scalar_o,
    illegal_o
);

  // ---------------------------------------------------------------- opcodes
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_OP_IMM32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_AMO = 7'b0101111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP32 = 7'b0111011;
  localparam [6:0] OPC_OP_V = 7'b1010111;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  // ---------------------------------------------------------------- fixed encodings
  localparam [31:0] INSN_ECALL = 32'h0000_0073;
  localparam [31:0] INSN_EBREAK = 32'h0010_0073;
  localparam [31:0] INSN_MRET = 32'h3020_0073;
  localparam [31:0] INSN_WFI = 32'h1050_0073;

  localparam [6:0] F7_BASE = 7'b0000000;
  localparam [6:0] F7_ALT = 7'b0100000;
  localparam [6:0] F7_MD = 7'b0000001;

  localparam [2:0] F3_ADD = 3'b000;
  localparam [2:0] F3_SLL = 3'b001;
  localparam [2:0] F3_SR = 3'b101;

  localparam [4:0] AMO_LR = 5'b00010;
  localparam [4:0] AMO_SC = 5'b00011;
  localparam [4:0] AMO_SWAP = 5'b00001;
  localparam [4:0] AMO_ADD = 5'b00000;
  localparam [4:0] AMO_XOR = 5'b00100;
  localparam [4:0] AMO_AND = 5'b01100;
  localparam [4:0] AMO_OR = 5'b01000;
  localparam [4:0] AMO_MIN = 5'b10000;
  localparam [4:0] AMO_MAX = 5'b10100;
  localparam [4:0] AMO_MINU = 5'b11000;
  localparam [4:0] AMO_MAXU = 5'b11100;

  // OP-V minor opcodes
  localparam [2:0] V_OPIVX = 3'b100;
  localparam [2:0] V_OPMVV = 3'b010;
  localparam [2:0] V_OPMVX = 3'b110;
  localparam [2:0] V_OPCFG = 3'b111;
  localparam [5:0] V_WXUNARY0 = 6'b010000;
  localparam [4:0] V_MV_X_S = 5'b00000;
  localparam [4:0] V_CPOP = 5'b10000;
  localparam [4:0] V_FIRST = 5'b10001;
  localparam [1:0] V_MOP_STRIDED = 2'b10;

  input wire [31:0] insn_i;
  input wire priv_m_i;
  input wire vs_on_i;
  input wire tw_i;
  output wire [4:0] rs1_o;
  output wire [4:0] rs2_o;
  output wire [4:0] rd_o;
  output reg use_rs1_o;
  output reg use_rs2_o;
  output reg write_rd_o;
  output reg [63:0] imm_o;
  output reg [2:0] alu_fn_o;
  output reg alu_alt_o;
  output reg alu_word_o;
  output reg a_pc_o;
  output reg a_zero_o;
  output reg b_imm_o;
  output reg is_branch_o;
  output reg is_jal_o;
  output reg is_jalr_o;
  output reg is_load_o;
  output reg is_store_o;
  output reg is_amo_o;
  output wire [4:0] amo_fn_o;
  output wire [1:0] mem_size_o;
  output wire mem_unsigned_o;
  output reg is_mul_o;
  output reg is_div_o;
  output wire [1:0] md_fn_o;
  output reg is_csr_o;
  output reg csr_write_o;
  output wire [1:0] csr_fn_o;
  output reg is_ecall_o;
  output reg is_ebreak_o;
  output reg is_mret_o;
  output reg is_wfi_o;
  output reg is_fence_o;
  output reg is_fence_i_o;
  output reg is_vec_o;
  output reg is_vec_mem_o;
  output reg is_vec_cfg_o;
  output reg is_vec_scalar_o;
  output reg illegal_o;

  // ---------------------------------------------------------------- fields
  wire [6:0] opcode = insn_i[6:0];
  wire [2:0] funct3 = insn_i[14:12];
  wire [6:0] funct7 = insn_i[31:25];
  wire [5:0] funct6 = insn_i[31:26];
  wire [4:0] funct5 = insn_i[31:27];

  assign rs1_o          = insn_i[19:15];
  assign rs2_o          = insn_i[24:20];
  assign rd_o           = insn_i[11:7];
  assign amo_fn_o       = funct5;
  assign mem_size_o     = funct3[1:0];
  assign mem_unsigned_o = funct3[2];
  assign md_fn_o        = funct3[1:0];
  assign csr_fn_o       = funct3[1:0];

  // ---------------------------------------------------------------- immediates
  wire [63:0] imm_i = {{52{insn_i[31]}}, insn_i[31:20]};
  wire [63:0] imm_s = {{52{insn_i[31]}}, insn_i[31:25], insn_i[11:7]};
  wire [63:0] imm_b = {{52{insn_i[31]}}, insn_i[7], insn_i[30:25], insn_i[11:8], 1'b0};
  wire [63:0] imm_u = {{32{insn_i[31]}}, insn_i[31:12], 12'b0};
  wire [63:0] imm_j = {{44{insn_i[31]}}, insn_i[19:12], insn_i[20], insn_i[30:21], 1'b0};
  wire [63:0] imm_z = {59'b0, insn_i[19:15]};

  // ---------------------------------------------------------------- sub-decodes
  wire vec_width = (funct3 == 3'b000) || (funct3[2] && (funct3 != 3'b100));
  wire amo_known = (funct5 == AMO_LR) || (funct5 == AMO_SC) || (funct5 == AMO_SWAP) ||
                   (funct5 == AMO_ADD) || (funct5 == AMO_XOR) || (funct5 == AMO_AND) ||
                   (funct5 == AMO_OR) || (funct5 == AMO_MIN) || (funct5 == AMO_MAX) ||
                   (funct5 == AMO_MINU) || (funct5 == AMO_MAXU);
  wire shift_imm_ok = (funct3 == F3_SLL) ? (funct6 == 6'b000000) :
                      (funct3 == F3_SR)  ? ((funct6 == 6'b000000) || (funct6 == 6'b010000)) :
                      1'b1;
  wire csr_writes = (funct3[1:0] == 2'b01) || (rs1_o != 5'd0);

  always @(*) begin
    use_rs1_o       = 1'b0;
    use_rs2_o       = 1'b0;
    write_rd_o      = 1'b0;
    imm_o           = 64'd0;
    alu_fn_o        = F3_ADD;
    alu_alt_o       = 1'b0;
    alu_word_o      = 1'b0;
    a_pc_o          = 1'b0;
    a_zero_o        = 1'b0;
    b_imm_o         = 1'b0;
    is_branch_o     = 1'b0;
    is_jal_o        = 1'b0;
    is_jalr_o       = 1'b0;
    is_load_o       = 1'b0;
    is_store_o      = 1'b0;
    is_amo_o        = 1'b0;
    is_mul_o        = 1'b0;
    is_div_o        = 1'b0;
    is_csr_o        = 1'b0;
    csr_write_o     = 1'b0;
    is_ecall_o      = 1'b0;
    is_ebreak_o     = 1'b0;
    is_mret_o       = 1'b0;
    is_wfi_o        = 1'b0;
    is_fence_o      = 1'b0;
    is_fence_i_o    = 1'b0;
    is_vec_o        = 1'b0;
    is_vec_mem_o    = 1'b0;
    is_vec_cfg_o    = 1'b0;
    is_vec_scalar_o = 1'b0;
    illegal_o       = 1'b0;

    case (opcode)

      // upper immediates
      OPC_LUI: begin
        write_rd_o = 1'b1;
        imm_o      = imm_u;
        a_zero_o   = 1'b1;
        b_imm_o    = 1'b1;
      end

      OPC_AUIPC: begin
        write_rd_o = 1'b1;
        imm_o      = imm_u;
        a_pc_o     = 1'b1;
        b_imm_o    = 1'b1;
      end

      // jumps and branches
      OPC_JAL: begin
        write_rd_o = 1'b1;
        imm_o      = imm_j;
        a_pc_o     = 1'b1;
        b_imm_o    = 1'b1;
        is_jal_o   = 1'b1;
      end

      OPC_JALR: begin
        use_rs1_o  = 1'b1;
        write_rd_o = 1'b1;
        imm_o      = imm_i;
        b_imm_o    = 1'b1;
        is_jalr_o  = 1'b1;
        illegal_o  = (funct3 != 3'b000);
      end

      OPC_BRANCH: begin
        use_rs1_o   = 1'b1;
        use_rs2_o   = 1'b1;
        imm_o       = imm_b;
        a_pc_o      = 1'b1;
        b_imm_o     = 1'b1;
        is_branch_o = 1'b1;
        illegal_o   = (funct3[2:1] == 2'b01);
      end

      // loads and stores
      OPC_LOAD: begin
        use_rs1_o  = 1'b1;
        write_rd_o = 1'b1;
        imm_o      = imm_i;
        b_imm_o    = 1'b1;
        is_load_o  = 1'b1;
        illegal_o  = (funct3 == 3'b111);
      end

      OPC_STORE: begin
        use_rs1_o  = 1'b1;
        use_rs2_o  = 1'b1;
        imm_o      = imm_s;
        b_imm_o    = 1'b1;
        is_store_o = 1'b1;
        illegal_o  = funct3[2];
      end

      OPC_AMO: begin
        b_imm_o = 1'b1;
        use_rs1_o = 1'b1;
        use_rs2_o = (funct5 != AMO_LR);
        write_rd_o = 1'b1;
        is_amo_o = 1'b1;
        illegal_o = (funct3[2:1] != 2'b01) || !amo_known || ((funct5 == AMO_LR) && (rs2_o != 5'd0));
      end

      // integer arithmetic
      OPC_OP_IMM: begin
        use_rs1_o  = 1'b1;
        write_rd_o = 1'b1;
        imm_o      = imm_i;
        b_imm_o    = 1'b1;
        alu_fn_o   = funct3;
        alu_alt_o  = (funct3 == F3_SR) && insn_i[30];
        illegal_o  = !shift_imm_ok;
      end

      OPC_OP_IMM32: begin
        use_rs1_o  = 1'b1;
        write_rd_o = 1'b1;
        imm_o      = imm_i;
        b_imm_o    = 1'b1;
        alu_fn_o   = funct3;
        alu_alt_o  = (funct3 == F3_SR) && insn_i[30];
        alu_word_o = 1'b1;
        case (funct3)
          F3_ADD:  illegal_o = 1'b0;
          F3_SLL:  illegal_o = (funct7 != F7_BASE);
          F3_SR:   illegal_o = (funct7 != F7_BASE) && (funct7 != F7_ALT);
          default: illegal_o = 1'b1;
        endcase
      end

      OPC_OP: begin
        use_rs1_o  = 1'b1;
        use_rs2_o  = 1'b1;
        write_rd_o = 1'b1;
        alu_fn_o   = funct3;
        alu_alt_o  = (funct7 == F7_ALT);
        if (funct7 == F7_MD) begin
          is_mul_o = !funct3[2];
          is_div_o = funct3[2];
        end
        illegal_o = !((funct7 == F7_BASE) || (funct7 == F7_MD) ||
                      ((funct7 == F7_ALT) && ((funct3 == F3_ADD) || (funct3 == F3_SR))));
      end

      OPC_OP32: begin
        use_rs1_o  = 1'b1;
        use_rs2_o  = 1'b1;
        write_rd_o = 1'b1;
        alu_fn_o   = funct3;
        alu_alt_o  = (funct7 == F7_ALT);
        alu_word_o = 1'b1;
        if (funct7 == F7_MD) begin
          is_mul_o  = (funct3 == 3'b000);
          is_div_o  = funct3[2];
          illegal_o = !((funct3 == 3'b000) || funct3[2]);
        end else if (funct7 == F7_BASE) begin
          illegal_o = !((funct3 == F3_ADD) || (funct3 == F3_SLL) || (funct3 == F3_SR));
        end else if (funct7 == F7_ALT) begin
          illegal_o = !((funct3 == F3_ADD) || (funct3 == F3_SR));
        end else begin
          illegal_o = 1'b1;
        end
      end

      // fences
      OPC_MISC_MEM: begin
        is_fence_o   = (funct3 == 3'b000);
        is_fence_i_o = (funct3 == 3'b001);
        illegal_o    = (funct3[2:1] != 2'b00);
      end

      // system and CSR
      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          is_ecall_o = (insn_i == INSN_ECALL);
          is_ebreak_o = (insn_i == INSN_EBREAK);
          is_mret_o = (insn_i == INSN_MRET);
          is_wfi_o = (insn_i == INSN_WFI);
          illegal_o   = !((insn_i == INSN_ECALL) || (insn_i == INSN_EBREAK) ||
                          ((insn_i == INSN_MRET) && priv_m_i) ||
                          ((insn_i == INSN_WFI) && (priv_m_i || !tw_i)));
        end else if (funct3 == 3'b100) begin
          illegal_o = 1'b1;
        end else begin
          is_csr_o    = 1'b1;
          csr_write_o = csr_writes;
          use_rs1_o   = !funct3[2];
          write_rd_o  = 1'b1;
          imm_o       = funct3[2] ? imm_z : 64'd0;
          a_zero_o    = funct3[2];
          b_imm_o     = 1'b1;
        end
      end

      // vector
      OPC_OP_V: begin
        is_vec_o  = 1'b1;
        illegal_o = !vs_on_i;
        imm_o     = 64'd0;
        b_imm_o   = 1'b1;
        case (funct3)
          V_OPIVX, V_OPMVX: use_rs1_o = 1'b1;
          V_OPMVV: begin
            if ((funct6 == V_WXUNARY0) &&
                ((rs1_o == V_MV_X_S) || (rs1_o == V_CPOP) || (rs1_o == V_FIRST))) begin
              write_rd_o      = 1'b1;
              is_vec_scalar_o = 1'b1;
            end
          end
          V_OPCFG: begin
            write_rd_o   = 1'b1;
            is_vec_cfg_o = 1'b1;
            use_rs1_o    = (insn_i[31:30] != 2'b11);
            use_rs2_o    = (insn_i[31] == 1'b1) && (insn_i[30] == 1'b0);
          end
          default:          ;
        endcase
      end

      OPC_LOAD_FP, OPC_STORE_FP: begin
        is_vec_o     = vec_width;
        is_vec_mem_o = vec_width;
        use_rs1_o    = 1'b1;
        use_rs2_o    = (insn_i[27:26] == V_MOP_STRIDED);
        imm_o        = 64'd0;
        b_imm_o      = 1'b1;
        illegal_o    = !vec_width || !vs_on_i;
      end

      default: illegal_o = 1'b1;
    endcase

    if (insn_i[1:0] != 2'b11) begin
      illegal_o = 1'b1;
    end
  end

endmodule

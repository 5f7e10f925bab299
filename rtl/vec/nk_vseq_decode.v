// ============================================================================
// nk_vseq_decode.v : vector legality check and decode at dispatch
// ============================================================================

module nk_vseq_decode (
    insn_i,
    rs1_i,
    rs2_i,
    vtype_sew_i,
    vtype_lmul_i,
    vill_i,
    vl_i,
    vstart_i,
    illegal_o,
    vset_o,
    vset_vtype_o,
    vset_vill_o,
    vset_vl_o,
    unit_o,
    cls_o,
    op_o,
    sew_o,
    emul_o,
    vd_o,
    vs1_o,
    vs2_o,
    vm_o,
    vs1_vec_o,
    ascalar_o,
    scalar_o,
    ext_o,
    evl_o,
    mem_store_o,
    mem_mode_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  // ---------------------------------------------------------------- major opcodes
  localparam [6:0] OPC_V = 7'b1010111;
  localparam [6:0] OPC_LOAD = 7'b0000111;
  localparam [6:0] OPC_STORE = 7'b0100111;

  // ---------------------------------------------------------------- funct3 of OP-V
  localparam [2:0] F3_IVV = 3'b000;
  localparam [2:0] F3_MVV = 3'b010;
  localparam [2:0] F3_IVI = 3'b011;
  localparam [2:0] F3_IVX = 3'b100;
  localparam [2:0] F3_MVX = 3'b110;
  localparam [2:0] F3_CFG = 3'b111;

  // slide flags above the cross-lane operation code
  localparam [6:0] SLIDE_UP = 7'b0100000;
  localparam [6:0] SLIDE_ONE = 7'b1000000;

  input wire [31:0] insn_i;
  input wire [63:0] rs1_i;
  input wire [63:0] rs2_i;
  input wire [1:0] vtype_sew_i;
  input wire [2:0] vtype_lmul_i;
  input wire vill_i;
  input wire [NK_VL_W-1:0] vl_i;
  input wire [NK_VSTART_W-1:0] vstart_i;
  output reg illegal_o;
  output reg vset_o;
  output wire [7:0] vset_vtype_o;
  output wire vset_vill_o;
  output wire [NK_VL_W-1:0] vset_vl_o;
  output reg [1:0] unit_o;
  output reg [3:0] cls_o;
  output reg [6:0] op_o;
  output reg [1:0] sew_o;
  output reg [2:0] emul_o;
  output wire [4:0] vd_o;
  output wire [4:0] vs1_o;
  output wire [4:0] vs2_o;
  output wire vm_o;
  output reg vs1_vec_o;
  output reg ascalar_o;
  output reg [63:0] scalar_o;
  output reg [1:0] ext_o;
  output reg [NK_VL_W-1:0] evl_o;
  output reg mem_store_o;
  output reg [2:0] mem_mode_o;

  // ==========================================================================
  // Fields
  // ==========================================================================

  wire [6:0] opcode = insn_i[6:0];
  wire [2:0] funct3 = insn_i[14:12];
  wire [5:0] funct6 = insn_i[31:26];
  wire [4:0] f_vd = insn_i[11:7];
  wire [4:0] f_vs1 = insn_i[19:15];
  wire [4:0] f_vs2 = insn_i[24:20];
  wire f_vm = insn_i[25];
  wire [2:0] f_nf = insn_i[31:29];
  wire f_mew = insn_i[28];
  wire [1:0] f_mop = insn_i[27:26];
  wire [4:0] f_umop = insn_i[24:20];
  wire [63:0] simm5 = {{59{f_vs1[4]}}, f_vs1};
  wire [63:0] uimm5 = {59'd0, f_vs1};

  assign vd_o  = f_vd;
  assign vs1_o = f_vs1;
  assign vs2_o = f_vs2;
  assign vm_o  = f_vm;

  // LMUL as a signed log2, -3 to 3
  wire signed [3:0] lmul_log = {vtype_lmul_i[2], vtype_lmul_i};
  wire signed [3:0] sew_log = {2'b00, vtype_sew_i};


  // ==========================================================================
  // vsetvl family
  // ==========================================================================

  nk_vseq_vset u_vset (
      .insn_i      (insn_i),
      .rs1_i       (rs1_i),
      .rs2_i       (rs2_i),
      .vl_i        (vl_i),
      .vset_vtype_o(vset_vtype_o),
      .vset_vill_o (vset_vill_o),
      .vset_vl_o   (vset_vl_o)
  );

  // ==========================================================================
  // Decode
  // ==========================================================================

  reg ok;
  reg is_mem;
  reg signed [3:0] eew_log;
  reg signed [3:0] emul_log;
  reg signed [3:0] wide_log;
  reg dst_mask;
  reg src_narrow_check;
  reg narrow_check;
  reg wide_vs2;
  reg needs_vstart0;
  reg scalar_rs1;
  reg scalar_simm;
  reg scalar_uimm;
  reg [3:0] nregs;
  reg slide_up;
  reg mask_src;

  always @(*) begin
    ok               = 1'b0;
    vset_o           = 1'b0;
    is_mem           = 1'b0;
    unit_o           = NK_VU_ALU;
    cls_o            = NK_VC_SINGLE;
    op_o             = 7'd0;
    sew_o            = vtype_sew_i;
    emul_log         = lmul_log;
    eew_log          = sew_log;
    wide_log         = lmul_log + 4'sd1;
    vs1_vec_o        = 1'b0;
    ascalar_o        = 1'b0;
    scalar_rs1       = 1'b0;
    scalar_simm      = 1'b0;
    scalar_uimm      = 1'b0;
    dst_mask         = 1'b0;
    src_narrow_check = 1'b0;
    narrow_check     = 1'b0;
    wide_vs2         = 1'b0;
    needs_vstart0    = 1'b0;
    ext_o            = 2'd0;
    evl_o            = vl_i;
    mem_store_o      = 1'b0;
    mem_mode_o       = NK_VMODE_UNIT;
    nregs            = 4'd1;
    slide_up         = 1'b0;
    mask_src         = 1'b0;

    case (opcode)

      // ---------------------------------------------------------------- memory
      OPC_LOAD, OPC_STORE: begin
        is_mem      = 1'b1;
        unit_o      = NK_VU_LSU;
        cls_o       = NK_VC_MEM;
        mem_store_o = opcode == OPC_STORE;
        case (funct3)
          3'b000:  eew_log = 4'sd0;
          3'b101:  eew_log = 4'sd1;
          3'b110:  eew_log = 4'sd2;
          default: eew_log = 4'sd3;
        endcase
        sew_o    = eew_log[1:0];
        emul_log = eew_log - sew_log + lmul_log;
        nregs    = {1'b0, f_nf} + 4'd1;
        if (!f_mew && (f_mop == 2'b00)) begin
          case (f_umop)
            5'b00000: begin
              ok = (f_nf == 3'd0) && !vill_i && (emul_log >= -4'sd3) && (emul_log <= 4'sd3);
            end
            5'b10000: begin
              mem_mode_o = NK_VMODE_FF;
              ok = !mem_store_o && (f_nf == 3'd0) && !vill_i && (emul_log >= -4'sd3) && (emul_log <= 4'sd3);
            end
            5'b01011: begin
              mem_mode_o = NK_VMODE_MASK;
              emul_log   = 4'sd0;
              evl_o      = (vl_i + 10'd7) >> 3;
              ok         = (f_nf == 3'd0) && (funct3 == 3'b000) && f_vm && !vill_i;
            end
            5'b01000: begin
              mem_mode_o = NK_VMODE_WHOLE;
              emul_log   = (f_nf == 3'd0) ? 4'sd0 : (f_nf == 3'd1) ? 4'sd1 :
                           (f_nf == 3'd3) ? 4'sd2 : 4'sd3;
              evl_o = ({6'd0, nregs} << 6) >> eew_log[1:0];
              ok         = f_vm && ((f_nf == 3'd0) || (f_nf == 3'd1) || (f_nf == 3'd3) || (f_nf == 3'd7))
                        && (!mem_store_o || (funct3 == 3'b000));
            end
            default: ok = 1'b0;
          endcase
        end else if (!f_mew && (f_mop == 2'b10)) begin
          mem_mode_o = NK_VMODE_STRIDE;
          ok = (f_nf == 3'd0) && !vill_i && (emul_log >= -4'sd3) && (emul_log <= 4'sd3);
        end else if (!f_mew && f_mop[0]) begin
          // Indexed: the data is at SEW and LMUL, and the width field gives
          // the index EEW, which travels in ext_o.
          mem_mode_o = NK_VMODE_INDEX;
          sew_o = vtype_sew_i;
          ext_o = eew_log[1:0];
          emul_log = lmul_log;
          ok = (f_nf == 3'd0) && !vill_i && ((eew_log - sew_log + lmul_log) >= -4'sd3)
            && ((eew_log - sew_log + lmul_log) <= 4'sd3);
        end
      end

      OPC_V: begin
        case (funct3)

          // ---------------------------------------------------------------- configuration
          F3_CFG: begin
            vset_o = 1'b1;
            ok = (insn_i[31] == 1'b0) || (insn_i[31:30] == 2'b11) || (insn_i[31:25] == 7'b1000000);
          end

          // ---------------------------------------------------------------- integer
          F3_IVV, F3_IVX, F3_IVI: begin
            vs1_vec_o   = funct3 == F3_IVV;
            ascalar_o   = funct3 != F3_IVV;
            scalar_rs1  = funct3 == F3_IVX;
            scalar_simm = funct3 == F3_IVI;
            ok          = !vill_i;
            case (funct6)
              6'b000000: op_o = NK_ALU_ADD;
              6'b000010: begin
                op_o = NK_ALU_SUB;
                ok   = ok && (funct3 != F3_IVI);
              end
              6'b000011: begin
                op_o = NK_ALU_RSUB;
                ok   = ok && (funct3 != F3_IVV);
              end
              6'b000100: op_o = NK_ALU_MINU;
              6'b000101: op_o = NK_ALU_MIN;
              6'b000110: op_o = NK_ALU_MAXU;
              6'b000111: op_o = NK_ALU_MAX;
              6'b001001: op_o = NK_ALU_AND;
              6'b001010: op_o = NK_ALU_OR;
              6'b001011: op_o = NK_ALU_XOR;
              6'b001110, 6'b001111: begin
                unit_o      = NK_VU_XL;
                cls_o       = NK_VC_XLOP;
                op_o        = {2'b00, NK_XL_SLIDE} | (funct6[0] ? 7'd0 : SLIDE_UP);
                scalar_simm = 1'b0;
                scalar_uimm = funct3 == F3_IVI;
                slide_up    = !funct6[0];
                ok          = ok && (funct3 != F3_IVV);
              end
              6'b010000: begin
                op_o = NK_ALU_ADC;
                ok   = ok && !f_vm;
              end
              6'b010001: begin
                op_o     = NK_ALU_MADC;
                cls_o    = NK_VC_MASKOUT;
                dst_mask = 1'b1;
              end
              6'b010010: begin
                op_o = NK_ALU_SBC;
                ok   = ok && !f_vm && (funct3 != F3_IVI);
              end
              6'b010011: begin
                op_o     = NK_ALU_MSBC;
                cls_o    = NK_VC_MASKOUT;
                dst_mask = 1'b1;
                ok       = ok && (funct3 != F3_IVI);
              end
              6'b010111: begin
                op_o = f_vm ? NK_ALU_MV : NK_ALU_MERGE;
                ok   = ok && (!f_vm || (f_vs2 == 5'd0));
              end
              6'b011000, 6'b011001, 6'b011010, 6'b011011,
              6'b011100, 6'b011101, 6'b011110, 6'b011111: begin
                op_o = NK_ALU_SEQ + {4'd0, funct6[2:0]};
                cls_o = NK_VC_MASKOUT;
                dst_mask = 1'b1;
                ok       = ok && !((funct3 == F3_IVI) && ((funct6 == 6'b011010) || (funct6 == 6'b011011)))
                              && !((funct3 == F3_IVV) && (funct6[2:1] == 2'b11));
              end
              6'b100000: op_o = NK_ALU_SADDU;
              6'b100001: op_o = NK_ALU_SADD;
              6'b100010: begin
                op_o = NK_ALU_SSUBU;
                ok   = ok && (funct3 != F3_IVI);
              end
              6'b100011: begin
                op_o = NK_ALU_SSUB;
                ok   = ok && (funct3 != F3_IVI);
              end
              6'b100101: begin
                op_o        = NK_ALU_SLL;
                scalar_simm = 1'b0;
                scalar_uimm = funct3 == F3_IVI;
              end
              6'b100111: begin
                if (funct3 == F3_IVI) begin
                  // whole-register move, which ignores vtype
                  op_o = NK_ALU_MV;
                  cls_o = NK_VC_WHOLE;
                  nregs = {1'b0, f_vs1[2:0]} + 4'd1;
                  emul_log = (f_vs1[2:0] == 3'd0) ? 4'sd0 : (f_vs1[2:0] == 3'd1) ? 4'sd1 :
                             (f_vs1[2:0] == 3'd3) ? 4'sd2 : 4'sd3;
                  ok       = f_vm && (f_vs1[4:3] == 2'b00)
                          && ((f_vs1[2:0] == 3'd0) || (f_vs1[2:0] == 3'd1)
                              || (f_vs1[2:0] == 3'd3) || (f_vs1[2:0] == 3'd7));
                end else begin
                  op_o   = NK_MAC_SMUL;
                  unit_o = NK_VU_MAC;
                  ok     = ok && (vtype_sew_i != 2'd3);
                end
              end
              6'b101000: begin
                op_o        = NK_ALU_SRL;
                scalar_simm = 1'b0;
                scalar_uimm = funct3 == F3_IVI;
              end
              6'b101001: begin
                op_o        = NK_ALU_SRA;
                scalar_simm = 1'b0;
                scalar_uimm = funct3 == F3_IVI;
              end
              6'b101010: begin
                op_o        = NK_ALU_SSRL;
                scalar_simm = 1'b0;
                scalar_uimm = funct3 == F3_IVI;
              end
              6'b101011: begin
                op_o        = NK_ALU_SSRA;
                scalar_simm = 1'b0;
                scalar_uimm = funct3 == F3_IVI;
              end
              6'b110000, 6'b110001: begin
                op_o          = funct6[0] ? NK_ALU_WREDSUM : NK_ALU_WREDSUMU;
                cls_o         = NK_VC_WRED;
                needs_vstart0 = 1'b1;
                ok            = ok && (funct3 == F3_IVV) && (vtype_sew_i != 2'd3);
              end
              6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
                op_o         = (funct6[1:0] == 2'b00) ? NK_ALU_NSRL : (funct6[1:0] == 2'b01) ? NK_ALU_NSRA :
                               (funct6[1:0] == 2'b10) ? NK_ALU_NCLIPU : NK_ALU_NCLIP;
                cls_o = NK_VC_NARROW;
                scalar_simm = 1'b0;
                scalar_uimm = funct3 == F3_IVI;
                narrow_check = 1'b1;
              end
              default:   ok = 1'b0;
            endcase
          end

          // ---------------------------------------------------------------- integer, OPM
          F3_MVV, F3_MVX: begin
            vs1_vec_o  = funct3 == F3_MVV;
            ascalar_o  = funct3 == F3_MVX;
            scalar_rs1 = funct3 == F3_MVX;
            ok         = !vill_i;
            case (funct6)
              6'b000000, 6'b000001, 6'b000010, 6'b000011,
              6'b000100, 6'b000101, 6'b000110, 6'b000111: begin
                op_o          = NK_ALU_REDSUM + {4'd0, funct6[2:0]};
                cls_o         = NK_VC_RED;
                needs_vstart0 = 1'b1;
                ok            = ok && (funct3 == F3_MVV);
              end
              6'b001110, 6'b001111: begin
                unit_o   = NK_VU_XL;
                cls_o    = NK_VC_XLOP;
                op_o     = {2'b00, NK_XL_SLIDE} | SLIDE_ONE | (funct6[0] ? 7'd0 : SLIDE_UP);
                slide_up = !funct6[0];
                ok       = ok && (funct3 == F3_MVX);
              end
              6'b001000: op_o = NK_ALU_AADDU;
              6'b001001: op_o = NK_ALU_AADD;
              6'b001010: op_o = NK_ALU_ASUBU;
              6'b001011: op_o = NK_ALU_ASUB;
              6'b010000: begin
                unit_o = NK_VU_XL;
                if ((funct3 == F3_MVV) && f_vm && (f_vs1 == 5'b00000)) begin
                  op_o     = {2'b00, NK_XL_MVXS};
                  cls_o    = NK_VC_XSCALAR;
                  emul_log = 4'sd0;
                end else if ((funct3 == F3_MVV) && ((f_vs1 == 5'b10000) || (f_vs1 == 5'b10001))) begin
                  op_o          = (f_vs1[0] == 1'b0) ? {2'b00, NK_XL_CPOP} : {2'b00, NK_XL_FIRST};
                  cls_o         = NK_VC_XSCALAR;
                  needs_vstart0 = 1'b1;
                  emul_log      = 4'sd0;
                end else if ((funct3 == F3_MVX) && f_vm && (f_vs2 == 5'b00000)) begin
                  unit_o   = NK_VU_ALU;
                  op_o     = NK_ALU_MV;
                  cls_o    = NK_VC_MVSX;
                  emul_log = 4'sd0;
                end else begin
                  ok = 1'b0;
                end
              end
              6'b010100: begin
                vs1_vec_o = 1'b0;
                ok        = ok && (funct3 == F3_MVV);
                case (f_vs1)
                  5'b10001: begin
                    op_o = NK_ALU_ID;
                    ok   = ok && (f_vs2 == 5'd0);
                  end
                  5'b10000: begin
                    unit_o        = NK_VU_XL;
                    cls_o         = NK_VC_XLOP;
                    op_o          = {2'b00, NK_XL_IOTA};
                    needs_vstart0 = 1'b1;
                    mask_src      = 1'b1;
                  end
                  5'b00001, 5'b00010, 5'b00011: begin
                    unit_o = NK_VU_XL;
                    cls_o = NK_VC_XLOP;
                    op_o          = (f_vs1[1:0] == 2'b01) ? {2'b00, NK_XL_MSBF} :
                                    (f_vs1[1:0] == 2'b10) ? {2'b00, NK_XL_MSOF} : {2'b00, NK_XL_MSIF};
                    needs_vstart0 = 1'b1;
                    mask_src = 1'b1;
                    dst_mask = 1'b1;
                    emul_log = 4'sd0;
                    ok = ok && (f_vm || (f_vd != 5'd0));
                  end
                  default: ok = 1'b0;
                endcase
              end
              6'b010010: begin
                cls_o = NK_VC_EXT;
                case (f_vs1)
                  5'b00010: begin
                    op_o  = NK_ALU_ZEXT8;
                    ext_o = 2'd3;
                  end
                  5'b00011: begin
                    op_o  = NK_ALU_SEXT8;
                    ext_o = 2'd3;
                  end
                  5'b00100: begin
                    op_o  = NK_ALU_ZEXT4;
                    ext_o = 2'd2;
                  end
                  5'b00101: begin
                    op_o  = NK_ALU_SEXT4;
                    ext_o = 2'd2;
                  end
                  5'b00110: begin
                    op_o  = NK_ALU_ZEXT2;
                    ext_o = 2'd1;
                  end
                  5'b00111: begin
                    op_o  = NK_ALU_SEXT2;
                    ext_o = 2'd1;
                  end
                  default: ok = 1'b0;
                endcase
                vs1_vec_o = 1'b0;
                ok = ok && (funct3 == F3_MVV) && ($signed({2'b00, ext_o}) <= sew_log) &&
                    ((lmul_log - $signed({2'b00, ext_o})) >= -4'sd3);
              end
              6'b011000, 6'b011001, 6'b011010, 6'b011011,
              6'b011100, 6'b011101, 6'b011110, 6'b011111: begin
                cls_o    = NK_VC_MASKLOG;
                dst_mask = 1'b1;
                emul_log = 4'sd0;
                case (funct6[2:0])
                  3'd0:    op_o = NK_ALU_MANDN;
                  3'd1:    op_o = NK_ALU_MAND;
                  3'd2:    op_o = NK_ALU_MOR;
                  3'd3:    op_o = NK_ALU_MXOR;
                  3'd4:    op_o = NK_ALU_MORN;
                  3'd5:    op_o = NK_ALU_MNAND;
                  3'd6:    op_o = NK_ALU_MNOR;
                  default: op_o = NK_ALU_MXNOR;
                endcase
                ok = ok && (funct3 == F3_MVV) && f_vm;
              end
              6'b100000: op_o = NK_ALU_DIVU;
              6'b100001: op_o = NK_ALU_DIV;
              6'b100010: op_o = NK_ALU_REMU;
              6'b100011: op_o = NK_ALU_REM;
              6'b100100: begin
                unit_o = NK_VU_MAC;
                op_o   = NK_MAC_MULHU;
                ok     = ok && (vtype_sew_i != 2'd3);
              end
              6'b100101: begin
                unit_o = NK_VU_MAC;
                op_o   = NK_MAC_MUL;
              end
              6'b100110: begin
                unit_o = NK_VU_MAC;
                op_o   = NK_MAC_MULHSU;
                ok     = ok && (vtype_sew_i != 2'd3);
              end
              6'b100111: begin
                unit_o = NK_VU_MAC;
                op_o   = NK_MAC_MULH;
                ok     = ok && (vtype_sew_i != 2'd3);
              end
              6'b101001: begin
                unit_o = NK_VU_MAC;
                op_o   = NK_MAC_MADD;
              end
              6'b101011: begin
                unit_o = NK_VU_MAC;
                op_o   = NK_MAC_NMSUB;
              end
              6'b101101: begin
                unit_o = NK_VU_MAC;
                op_o   = NK_MAC_MACC;
              end
              6'b101111: begin
                unit_o = NK_VU_MAC;
                op_o   = NK_MAC_NMSAC;
              end
              6'b110000, 6'b110001, 6'b110010, 6'b110011: begin
                op_o             = NK_ALU_WADDU + {5'd0, funct6[1:0]};
                cls_o            = NK_VC_WIDEN;
                emul_log         = wide_log;
                src_narrow_check = 1'b1;
              end
              6'b110100, 6'b110101, 6'b110110, 6'b110111: begin
                op_o             = NK_ALU_WADDUW + {5'd0, funct6[1:0]};
                cls_o            = NK_VC_WIDEW;
                emul_log         = wide_log;
                wide_vs2         = 1'b1;
                src_narrow_check = 1'b1;
              end
              6'b111000, 6'b111010, 6'b111011: begin
                unit_o = NK_VU_MAC;
                op_o             = (funct6[1:0] == 2'b00) ? NK_MAC_WMULU :
                                   (funct6[1:0] == 2'b10) ? NK_MAC_WMULSU : NK_MAC_WMUL;
                cls_o = NK_VC_WMAC;
                emul_log = wide_log;
                src_narrow_check = 1'b1;
              end
              6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
                unit_o = NK_VU_MAC;
                op_o             = (funct6[1:0] == 2'b00) ? NK_MAC_WMACCU :
                                   (funct6[1:0] == 2'b01) ? NK_MAC_WMACC :
                                   (funct6[1:0] == 2'b10) ? NK_MAC_WMACCUS : NK_MAC_WMACCSU;
                cls_o = NK_VC_WMAC;
                emul_log = wide_log;
                src_narrow_check = 1'b1;
                ok = ok && !((funct6[1:0] == 2'b10) && (funct3 == F3_MVV));
              end
              default:   ok = 1'b0;
            endcase
          end

          default: ok = 1'b0;
        endcase
      end

      default: ok = 1'b0;
    endcase


    // ---------------------------------------------------------------- scalar operand
    if (scalar_rs1) begin
      scalar_o = rs1_i;
    end else if (scalar_uimm) begin
      scalar_o = uimm5;
    end else if (scalar_simm) begin
      scalar_o = simm5;
    end else begin
      scalar_o = rs1_i;
    end

    emul_o = emul_log[2:0];
  end

  // ==========================================================================
  // Register group rules
  // ==========================================================================

  wire legal;

  nk_vseq_legal u_legal (
      .vd_i              (f_vd),
      .vs1_i             (f_vs1),
      .vs2_i             (f_vs2),
      .vm_i              (f_vm),
      .vtype_sew_i       (vtype_sew_i),
      .vtype_lmul_i      (vtype_lmul_i),
      .vstart_i          (vstart_i),
      .vset_i            (vset_o),
      .is_mem_i          (is_mem),
      .mem_store_i       (mem_store_o),
      .unit_i            (unit_o),
      .cls_i             (cls_o),
      .op_i              (op_o),
      .emul_log_i        (emul_log),
      .vs1_vec_i         (vs1_vec_o),
      .dst_mask_i        (dst_mask),
      .src_narrow_check_i(src_narrow_check),
      .narrow_check_i    (narrow_check),
      .wide_vs2_i        (wide_vs2),
      .needs_vstart0_i   (needs_vstart0),
      .slide_up_i        (slide_up),
      .mask_src_i        (mask_src),
      .index_i           (mem_mode_o == NK_VMODE_INDEX),
      .ext_i             (ext_o),
      .legal_o           (legal)
  );

  always @(*) begin
    illegal_o = !(ok && legal);
  end

endmodule

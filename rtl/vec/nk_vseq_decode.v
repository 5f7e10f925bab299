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

  // ---------------------------------------------------------------- units
  localparam [1:0] U_ALU = 2'd0;
  localparam [1:0] U_MAC = 2'd1;
  localparam [1:0] U_XL = 2'd2;
  localparam [1:0] U_LSU = 2'd3;

  // ---------------------------------------------------------------- classes
  localparam [3:0] C_SINGLE = 4'd0;
  localparam [3:0] C_WIDEN = 4'd1;
  localparam [3:0] C_WMAC = 4'd2;
  localparam [3:0] C_NARROW = 4'd3;
  localparam [3:0] C_EXT = 4'd4;
  localparam [3:0] C_MASKOUT = 4'd5;
  localparam [3:0] C_MASKLOG = 4'd6;
  localparam [3:0] C_RED = 4'd7;
  localparam [3:0] C_XSCALAR = 4'd8;
  localparam [3:0] C_MVSX = 4'd9;
  localparam [3:0] C_WHOLE = 4'd10;
  localparam [3:0] C_MEM = 4'd11;
  localparam [3:0] C_WIDEW = 4'd12;
  localparam [3:0] C_WRED = 4'd14;
  localparam [3:0] C_XLOP = 4'd15;

  // slide flags above the cross-lane operation code
  localparam [6:0] SLIDE_UP = 7'b0100000;
  localparam [6:0] SLIDE_ONE = 7'b1000000;

  // ---------------------------------------------------------------- memory modes
  localparam [2:0] MODE_UNIT = 3'd0;
  localparam [2:0] MODE_MASK = 3'd1;
  localparam [2:0] MODE_WHOLE = 3'd2;
  localparam [2:0] MODE_FF = 3'd5;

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
  output reg [7:0] vset_vtype_o;
  output reg vset_vill_o;
  output reg [NK_VL_W-1:0] vset_vl_o;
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

  reg [10:0] new_vtype_raw;
  reg [63:0] avl;
  reg avl_keep;
  reg avl_max;
  reg new_vill;
  reg signed [3:0] new_lmul_log;
  reg [3:0] vlmax_log;
  reg [NK_VL_W:0] vlmax;
  reg signed [4:0] old_ratio;
  reg signed [4:0] new_ratio;

  always @(*) begin
    if (insn_i[31] == 1'b0) begin
      new_vtype_raw = insn_i[30:20];
    end else if (insn_i[30] == 1'b1) begin
      new_vtype_raw = {1'b0, insn_i[29:20]};
    end else begin
      new_vtype_raw = rs2_i[10:0];
    end
    avl = (insn_i[31:30] == 2'b11) ? uimm5 : rs1_i;
    avl_max = (insn_i[31:30] != 2'b11) && (f_vs1 == 5'd0) && (f_vd != 5'd0);
    avl_keep = (insn_i[31:30] != 2'b11) && (f_vs1 == 5'd0) && (f_vd == 5'd0);

    new_lmul_log = {new_vtype_raw[2], new_vtype_raw[2:0]};
    new_vill     = (new_vtype_raw[5] == 1'b1) || (new_vtype_raw[10:8] != 3'd0)
                || (new_vtype_raw[2] == 1'b1)
                || ((insn_i[31:30] == 2'b10) && (rs2_i[63:11] != 53'd0))
;
    vlmax_log = 4'd6 - {2'b00, new_vtype_raw[4:3]} + new_lmul_log;
    vlmax = {{NK_VL_W{1'b0}}, 1'b1} << vlmax_log;
    old_ratio = $signed({3'b000, vtype_sew_i}) - {lmul_log[3], lmul_log};
    new_ratio = $signed({3'b000, new_vtype_raw[4:3]}) - {new_lmul_log[3], new_lmul_log};

    // keeping vl under a new SEW/LMUL ratio is reserved, and sets vill
    if (avl_keep && (vill_i || (old_ratio != new_ratio))) begin
      new_vill = 1'b1;
    end

    vset_vill_o  = new_vill;
    vset_vtype_o = new_vill ? 8'd0 : new_vtype_raw[7:0];
    if (new_vill) begin
      vset_vl_o = {NK_VL_W{1'b0}};
    end else if (avl_keep) begin
      vset_vl_o = vl_i;
    end else if (avl_max || (avl >= {53'd0, vlmax})) begin
      vset_vl_o = vlmax[NK_VL_W-1:0];
    end else begin
      vset_vl_o = avl[NK_VL_W-1:0];
    end
  end

  // ==========================================================================
  // Register group checks
  // ==========================================================================

  // A group of 2^e registers (e >= 0) must start on a multiple of 2^e.
  function automatic aligned;
    input [2:0] reg_num;
    input signed [3:0] group_log;
    begin
      case (group_log)
        4'sd1:   aligned = reg_num[0] == 1'b0;
        4'sd2:   aligned = reg_num[1:0] == 2'b00;
        4'sd3:   aligned = reg_num[2:0] == 3'b000;
        default: aligned = 1'b1;
      endcase
    end
  endfunction

  function automatic [5:0] regs_of;
    input signed [3:0] group_log;
    begin
      regs_of = (group_log <= 0) ? 6'd1 : (6'd1 << group_log[1:0]);
    end
  endfunction

  function automatic overlap;
    input [4:0] a;
    input [5:0] na;
    input [4:0] b;
    input [5:0] nb;
    begin
      overlap = ({1'b0, a} < ({1'b0, b} + nb)) && ({1'b0, b} < ({1'b0, a} + na));
    end
  endfunction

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
  reg single_dst;

  always @(*) begin
    ok               = 1'b0;
    vset_o           = 1'b0;
    is_mem           = 1'b0;
    unit_o           = U_ALU;
    cls_o            = C_SINGLE;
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
    mem_mode_o       = MODE_UNIT;
    nregs            = 4'd1;
    slide_up         = 1'b0;
    mask_src         = 1'b0;

    case (opcode)

      // ---------------------------------------------------------------- memory
      OPC_LOAD, OPC_STORE: begin
        is_mem      = 1'b1;
        unit_o      = U_LSU;
        cls_o       = C_MEM;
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
              mem_mode_o = MODE_FF;
              ok = !mem_store_o && (f_nf == 3'd0) && !vill_i && (emul_log >= -4'sd3) && (emul_log <= 4'sd3);
            end
            5'b01011: begin
              mem_mode_o = MODE_MASK;
              emul_log   = 4'sd0;
              evl_o      = (vl_i + 10'd7) >> 3;
              ok         = (f_nf == 3'd0) && (funct3 == 3'b000) && f_vm && !vill_i;
            end
            5'b01000: begin
              mem_mode_o = MODE_WHOLE;
              emul_log   = (f_nf == 3'd0) ? 4'sd0 : (f_nf == 3'd1) ? 4'sd1 :
                           (f_nf == 3'd3) ? 4'sd2 : 4'sd3;
              evl_o = ({6'd0, nregs} << 6) >> eew_log[1:0];
              ok         = f_vm && ((f_nf == 3'd0) || (f_nf == 3'd1) || (f_nf == 3'd3) || (f_nf == 3'd7))
                        && (!mem_store_o || (funct3 == 3'b000));
            end
            default: ok = 1'b0;
          endcase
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
                unit_o      = U_XL;
                cls_o       = C_XLOP;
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
                cls_o    = C_MASKOUT;
                dst_mask = 1'b1;
              end
              6'b010010: begin
                op_o = NK_ALU_SBC;
                ok   = ok && !f_vm && (funct3 != F3_IVI);
              end
              6'b010011: begin
                op_o     = NK_ALU_MSBC;
                cls_o    = C_MASKOUT;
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
                cls_o = C_MASKOUT;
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
                  cls_o = C_WHOLE;
                  nregs = {1'b0, f_vs1[2:0]} + 4'd1;
                  emul_log = (f_vs1[2:0] == 3'd0) ? 4'sd0 : (f_vs1[2:0] == 3'd1) ? 4'sd1 :
                             (f_vs1[2:0] == 3'd3) ? 4'sd2 : 4'sd3;
                  ok       = f_vm && (f_vs1[4:3] == 2'b00)
                          && ((f_vs1[2:0] == 3'd0) || (f_vs1[2:0] == 3'd1)
                              || (f_vs1[2:0] == 3'd3) || (f_vs1[2:0] == 3'd7));
                end else begin
                  op_o   = NK_MAC_SMUL;
                  unit_o = U_MAC;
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
                cls_o         = C_WRED;
                needs_vstart0 = 1'b1;
                ok            = ok && (funct3 == F3_IVV) && (vtype_sew_i != 2'd3);
              end
              6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
                op_o         = (funct6[1:0] == 2'b00) ? NK_ALU_NSRL : (funct6[1:0] == 2'b01) ? NK_ALU_NSRA :
                               (funct6[1:0] == 2'b10) ? NK_ALU_NCLIPU : NK_ALU_NCLIP;
                cls_o = C_NARROW;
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
                cls_o         = C_RED;
                needs_vstart0 = 1'b1;
                ok            = ok && (funct3 == F3_MVV);
              end
              6'b001110, 6'b001111: begin
                unit_o   = U_XL;
                cls_o    = C_XLOP;
                op_o     = {2'b00, NK_XL_SLIDE} | SLIDE_ONE | (funct6[0] ? 7'd0 : SLIDE_UP);
                slide_up = !funct6[0];
                ok       = ok && (funct3 == F3_MVX);
              end
              6'b001000: op_o = NK_ALU_AADDU;
              6'b001001: op_o = NK_ALU_AADD;
              6'b001010: op_o = NK_ALU_ASUBU;
              6'b001011: op_o = NK_ALU_ASUB;
              6'b010000: begin
                unit_o = U_XL;
                if ((funct3 == F3_MVV) && f_vm && (f_vs1 == 5'b00000)) begin
                  op_o     = {2'b00, NK_XL_MVXS};
                  cls_o    = C_XSCALAR;
                  emul_log = 4'sd0;
                end else if ((funct3 == F3_MVV) && ((f_vs1 == 5'b10000) || (f_vs1 == 5'b10001))) begin
                  op_o          = (f_vs1[0] == 1'b0) ? {2'b00, NK_XL_CPOP} : {2'b00, NK_XL_FIRST};
                  cls_o         = C_XSCALAR;
                  needs_vstart0 = 1'b1;
                  emul_log      = 4'sd0;
                end else if ((funct3 == F3_MVX) && f_vm && (f_vs2 == 5'b00000)) begin
                  unit_o   = U_ALU;
                  op_o     = NK_ALU_MV;
                  cls_o    = C_MVSX;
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
                    unit_o        = U_XL;
                    cls_o         = C_XLOP;
                    op_o          = {2'b00, NK_XL_IOTA};
                    needs_vstart0 = 1'b1;
                    mask_src      = 1'b1;
                  end
                  5'b00001, 5'b00010, 5'b00011: begin
                    unit_o = U_XL;
                    cls_o = C_XLOP;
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
                cls_o = C_EXT;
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
                cls_o    = C_MASKLOG;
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
                unit_o = U_MAC;
                op_o   = NK_MAC_MULHU;
                ok     = ok && (vtype_sew_i != 2'd3);
              end
              6'b100101: begin
                unit_o = U_MAC;
                op_o   = NK_MAC_MUL;
              end
              6'b100110: begin
                unit_o = U_MAC;
                op_o   = NK_MAC_MULHSU;
                ok     = ok && (vtype_sew_i != 2'd3);
              end
              6'b100111: begin
                unit_o = U_MAC;
                op_o   = NK_MAC_MULH;
                ok     = ok && (vtype_sew_i != 2'd3);
              end
              6'b101001: begin
                unit_o = U_MAC;
                op_o   = NK_MAC_MADD;
              end
              6'b101011: begin
                unit_o = U_MAC;
                op_o   = NK_MAC_NMSUB;
              end
              6'b101101: begin
                unit_o = U_MAC;
                op_o   = NK_MAC_MACC;
              end
              6'b101111: begin
                unit_o = U_MAC;
                op_o   = NK_MAC_NMSAC;
              end
              6'b110000, 6'b110001, 6'b110010, 6'b110011: begin
                op_o             = NK_ALU_WADDU + {5'd0, funct6[1:0]};
                cls_o            = C_WIDEN;
                emul_log         = wide_log;
                src_narrow_check = 1'b1;
              end
              6'b110100, 6'b110101, 6'b110110, 6'b110111: begin
                op_o             = NK_ALU_WADDUW + {5'd0, funct6[1:0]};
                cls_o            = C_WIDEW;
                emul_log         = wide_log;
                wide_vs2         = 1'b1;
                src_narrow_check = 1'b1;
              end
              6'b111000, 6'b111010, 6'b111011: begin
                unit_o = U_MAC;
                op_o             = (funct6[1:0] == 2'b00) ? NK_MAC_WMULU :
                                   (funct6[1:0] == 2'b10) ? NK_MAC_WMULSU : NK_MAC_WMUL;
                cls_o = C_WMAC;
                emul_log = wide_log;
                src_narrow_check = 1'b1;
              end
              6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
                unit_o = U_MAC;
                op_o             = (funct6[1:0] == 2'b00) ? NK_MAC_WMACCU :
                                   (funct6[1:0] == 2'b01) ? NK_MAC_WMACC :
                                   (funct6[1:0] == 2'b10) ? NK_MAC_WMACCUS : NK_MAC_WMACCSU;
                cls_o = C_WMAC;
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

    // ---------------------------------------------------------------- shared legality
    if ((cls_o == C_WIDEN) || (cls_o == C_WIDEW) || (cls_o == C_WMAC) || narrow_check) begin
      ok = ok && (vtype_sew_i != 2'd3) && (lmul_log != 4'sd3);
    end
    single_dst = dst_mask || (cls_o == C_RED) || (cls_o == C_WRED);
    if (!is_mem && !vset_o && (cls_o != C_WHOLE) && (cls_o != C_MASKLOG) && (cls_o != C_XSCALAR)
        && (cls_o != C_MVSX)) begin
      ok = ok && aligned(f_vd[2:0], single_dst ? 4'sd0 : emul_log) &&
          (mask_src || aligned(f_vs2[2:0], (wide_vs2 || narrow_check) ? wide_log : lmul_log));
      if (vs1_vec_o) begin
        ok = ok && aligned(
          f_vs1[2:0],
          ((cls_o == C_RED) || (cls_o == C_WRED)) ? 4'sd0 :
                                  (cls_o == C_WIDEN || cls_o == C_WIDEW || cls_o == C_WMAC) ? lmul_log :
                                  lmul_log
        );
      end
    end

    // viota and the set-before-first family may not overlap their mask source
    if (mask_src && overlap(f_vd, dst_mask ? 6'd1 : regs_of(lmul_log), f_vs2, 6'd1)) begin
      ok = 1'b0;
    end

    // a slide up may not overlap its source
    if (slide_up && overlap(f_vd, regs_of(lmul_log), f_vs2, regs_of(lmul_log))) begin
      ok = 1'b0;
    end
    if (cls_o == C_EXT) begin
      ok = ok && aligned(f_vd[2:0], lmul_log) &&
          !overlap(f_vd, regs_of(lmul_log), f_vs2, regs_of(lmul_log - $signed({2'b00, ext_o})));
    end
    if (cls_o == C_WHOLE) begin
      ok = ok && aligned(f_vd[2:0], emul_log) && aligned(f_vs2[2:0], emul_log);
    end
    if (is_mem) begin
      ok = ok && aligned(f_vd[2:0], emul_log);
    end

    // masked writes may not overlap v0, except mask results
    if (!f_vm && !dst_mask && (cls_o != C_RED) && (cls_o != C_WRED) && (cls_o != C_XSCALAR) && !vset_o
        && (f_vd == 5'd0)
        && !(is_mem && mem_store_o)) begin
      ok = 1'b0;
    end
    if ((op_o == NK_ALU_ADC || op_o == NK_ALU_SBC || op_o == NK_ALU_MERGE) && (cls_o == C_SINGLE)
        && !is_mem && !vset_o && (f_vd == 5'd0) && (unit_o == U_ALU)) begin
      ok = 1'b0;
    end

    // widening: a narrow source may overlap only the top of the destination
    if (src_narrow_check) begin
      if (overlap(
              f_vd, regs_of(wide_log), f_vs2, regs_of(lmul_log)
          ) && !wide_vs2 && !((lmul_log >= 0) && (({1'b0, f_vs2} + regs_of(
              lmul_log
          )) == ({1'b0, f_vd} + regs_of(
              wide_log
          ))))) begin
        ok = 1'b0;
      end
      if (vs1_vec_o && overlap(
              f_vd, regs_of(wide_log), f_vs1, regs_of(lmul_log)
          ) && !((lmul_log >= 0) && (({1'b0, f_vs1} + regs_of(
              lmul_log
          )) == ({1'b0, f_vd} + regs_of(
              wide_log
          ))))) begin
        ok = 1'b0;
      end
    end

    // narrowing: the destination may overlap only the bottom of the source
    if (narrow_check && overlap(
            f_vd, regs_of(lmul_log), f_vs2, regs_of(wide_log)
        ) && (f_vd != f_vs2)) begin
      ok = 1'b0;
    end

    // mask results: the destination may overlap only the bottom of a source
    if ((cls_o == C_MASKOUT) && (lmul_log > 0)) begin
      if (overlap(f_vd, 6'd1, f_vs2, regs_of(lmul_log)) && (f_vd != f_vs2)) begin
        ok = 1'b0;
      end
      if (vs1_vec_o && overlap(f_vd, 6'd1, f_vs1, regs_of(lmul_log)) && (f_vd != f_vs1)) begin
        ok = 1'b0;
      end
    end

    if (needs_vstart0 && (vstart_i != {NK_VSTART_W{1'b0}})) begin
      ok = 1'b0;
    end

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

    emul_o    = emul_log[2:0];
    illegal_o = !ok;
  end

endmodule

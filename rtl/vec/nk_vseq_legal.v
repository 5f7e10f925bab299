// ============================================================================
// nk_vseq_legal.v : register group rules of a decoded vector instruction
// ============================================================================

module nk_vseq_legal (
    vd_i,
    vs1_i,
    vs2_i,
    vm_i,
    vtype_sew_i,
    vtype_lmul_i,
    vstart_i,
    vset_i,
    is_mem_i,
    mem_store_i,
    unit_i,
    cls_i,
    op_i,
    emul_log_i,
    vs1_vec_i,
    dst_mask_i,
    src_narrow_check_i,
    narrow_check_i,
    wide_vs2_i,
    needs_vstart0_i,
    slide_up_i,
    mask_src_i,
    ext_i,
    legal_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  input wire [4:0] vd_i;
  input wire [4:0] vs1_i;
  input wire [4:0] vs2_i;
  input wire vm_i;
  input wire [1:0] vtype_sew_i;
  input wire [2:0] vtype_lmul_i;
  input wire [NK_VSTART_W-1:0] vstart_i;
  input wire vset_i;
  input wire is_mem_i;
  input wire mem_store_i;
  input wire [1:0] unit_i;
  input wire [3:0] cls_i;
  input wire [6:0] op_i;
  input wire [3:0] emul_log_i;
  input wire vs1_vec_i;
  input wire dst_mask_i;
  input wire src_narrow_check_i;
  input wire narrow_check_i;
  input wire wide_vs2_i;
  input wire needs_vstart0_i;
  input wire slide_up_i;
  input wire mask_src_i;
  input wire [1:0] ext_i;
  output reg legal_o;

  // LMUL as a signed log2, -3 to 3
  wire signed [3:0] lmul_log = {vtype_lmul_i[2], vtype_lmul_i};
  wire signed [3:0] wide_log = lmul_log + 4'sd1;
  wire signed [3:0] emul_log = emul_log_i;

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

  reg single_dst;

  always @(*) begin
    legal_o = 1'b1;
    if ((cls_i == NK_VC_WIDEN) || (cls_i == NK_VC_WIDEW) || (cls_i == NK_VC_WMAC) || narrow_check_i) begin
      legal_o = legal_o && (vtype_sew_i != 2'd3) && (lmul_log != 4'sd3);
    end
    single_dst = dst_mask_i || (cls_i == NK_VC_RED) || (cls_i == NK_VC_WRED);
    if (!is_mem_i && !vset_i && (cls_i != NK_VC_WHOLE) && (cls_i != NK_VC_MASKLOG) && (cls_i != NK_VC_XSCALAR)
        && (cls_i != NK_VC_MVSX)) begin
      legal_o = legal_o && aligned(vd_i[2:0], single_dst ? 4'sd0 : emul_log) &&
          (mask_src_i || aligned(vs2_i[2:0], (wide_vs2_i || narrow_check_i) ? wide_log : lmul_log));
      if (vs1_vec_i) begin
        legal_o = legal_o &&
            aligned(vs1_i[2:0], ((cls_i == NK_VC_RED) || (cls_i == NK_VC_WRED)) ? 4'sd0 : lmul_log);
      end
    end

    // viota and the set-before-first family may not overlap their mask source
    if (mask_src_i && overlap(vd_i, dst_mask_i ? 6'd1 : regs_of(lmul_log), vs2_i, 6'd1)) begin
      legal_o = 1'b0;
    end

    // a slide up may not overlap its source
    if (slide_up_i && overlap(vd_i, regs_of(lmul_log), vs2_i, regs_of(lmul_log))) begin
      legal_o = 1'b0;
    end
    if (cls_i == NK_VC_EXT) begin
      legal_o = legal_o && aligned(vd_i[2:0], lmul_log) &&
          !overlap(vd_i, regs_of(lmul_log), vs2_i, regs_of(lmul_log - $signed({2'b00, ext_i})));
    end
    if (cls_i == NK_VC_WHOLE) begin
      legal_o = legal_o && aligned(vd_i[2:0], emul_log) && aligned(vs2_i[2:0], emul_log);
    end
    if (is_mem_i) begin
      legal_o = legal_o && aligned(vd_i[2:0], emul_log);
    end

    // masked writes may not overlap v0, except mask results
    if (!vm_i && !dst_mask_i && (cls_i != NK_VC_RED) && (cls_i != NK_VC_WRED) && (cls_i != NK_VC_XSCALAR) && !vset_i
        && (vd_i == 5'd0)
        && !(is_mem_i && mem_store_i)) begin
      legal_o = 1'b0;
    end
    if ((op_i == NK_ALU_ADC || op_i == NK_ALU_SBC || op_i == NK_ALU_MERGE) && (cls_i == NK_VC_SINGLE)
        && !is_mem_i && !vset_i && (vd_i == 5'd0) && (unit_i == NK_VU_ALU)) begin
      legal_o = 1'b0;
    end

    // widening: a narrow source may overlap only the top of the destination
    if (src_narrow_check_i) begin
      if (overlap(
              vd_i, regs_of(wide_log), vs2_i, regs_of(lmul_log)
          ) && !wide_vs2_i && !((lmul_log >= 0) && (({1'b0, vs2_i} + regs_of(
              lmul_log
          )) == ({1'b0, vd_i} + regs_of(
              wide_log
          ))))) begin
        legal_o = 1'b0;
      end
      if (vs1_vec_i && overlap(
              vd_i, regs_of(wide_log), vs1_i, regs_of(lmul_log)
          ) && !((lmul_log >= 0) && (({1'b0, vs1_i} + regs_of(
              lmul_log
          )) == ({1'b0, vd_i} + regs_of(
              wide_log
          ))))) begin
        legal_o = 1'b0;
      end
    end

    // narrowing: the destination may overlap only the bottom of the source
    if (narrow_check_i && overlap(
            vd_i, regs_of(lmul_log), vs2_i, regs_of(wide_log)
        ) && (vd_i != vs2_i)) begin
      legal_o = 1'b0;
    end

    // mask results: the destination may overlap only the bottom of a source
    if ((cls_i == NK_VC_MASKOUT) && (lmul_log > 0)) begin
      if (overlap(vd_i, 6'd1, vs2_i, regs_of(lmul_log)) && (vd_i != vs2_i)) begin
        legal_o = 1'b0;
      end
      if (vs1_vec_i && overlap(vd_i, 6'd1, vs1_i, regs_of(lmul_log)) && (vd_i != vs1_i)) begin
        legal_o = 1'b0;
      end
    end

    if (needs_vstart0_i && (vstart_i != {NK_VSTART_W{1'b0}})) begin
      legal_o = 1'b0;
    end
  end

endmodule

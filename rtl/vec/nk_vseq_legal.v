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
    index_i,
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
  input wire index_i;
  input wire [1:0] ext_i;
  output reg legal_o;

  // LMUL as a signed log2, -3 to 3
  wire signed [3:0] lmul_log = {vtype_lmul_i[2], vtype_lmul_i};
  wire signed [3:0] wide_log = lmul_log + 4'sd1;
  wire signed [3:0] emul_log = emul_log_i;
  wire signed [3:0] ext_log = lmul_log - $signed({2'b00, ext_i});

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

  // Groups that are aligned to their size either nest or stay apart, so the
  // overlap rules below compare register bits instead of adding counts.
  // Where a group is not aligned the instruction is illegal anyway.
  function automatic [4:0] high_mask;
    input signed [3:0] group_log;
    begin
      case (group_log)
        4'sd1:   high_mask = 5'b11110;
        4'sd2:   high_mask = 5'b11100;
        4'sd3:   high_mask = 5'b11000;
        default: high_mask = 5'b11111;
      endcase
    end
  endfunction

  // b lies in the group of 2^group_log registers that holds a
  function automatic same_group;
    input [4:0] a;
    input [4:0] b;
    input signed [3:0] group_log;
    begin
      same_group = ((a ^ b) & high_mask(group_log)) == 5'd0;
    end
  endfunction

  // a group of 2^part_log registers at b is the top part of its group of
  // 2^group_log registers
  function automatic top_part;
    input [4:0] b;
    input signed [3:0] group_log;
    input signed [3:0] part_log;
    begin
      top_part = (part_log >= 0) && ((~b & ~high_mask(group_log) & high_mask(part_log)) == 5'd0);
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
          (mask_src_i || aligned(vs2_i[2:0], (wide_vs2_i || narrow_check_i) ? wide_log :
                                             (cls_i == NK_VC_EXT) ? ext_log : lmul_log));
      if (vs1_vec_i) begin
        legal_o = legal_o &&
            aligned(vs1_i[2:0], ((cls_i == NK_VC_RED) || (cls_i == NK_VC_WRED)) ? 4'sd0 : lmul_log);
      end
    end

    // viota and the set-before-first family may not overlap their mask source
    if (mask_src_i && same_group(vd_i, vs2_i, dst_mask_i ? 4'sd0 : lmul_log)) begin
      legal_o = 1'b0;
    end

    // a slide up may not overlap its source
    if (slide_up_i && same_group(vd_i, vs2_i, lmul_log)) begin
      legal_o = 1'b0;
    end
    // extension: a source of at least one register may overlap only the top
    // of the destination
    if (cls_i == NK_VC_EXT) begin
      legal_o = legal_o && aligned(vd_i[2:0], lmul_log);
      if (same_group(vd_i, vs2_i, lmul_log) && !top_part(vs2_i, lmul_log, ext_log)) begin
        legal_o = 1'b0;
      end
    end
    if (cls_i == NK_VC_WHOLE) begin
      legal_o = legal_o && aligned(vd_i[2:0], emul_log) && aligned(vs2_i[2:0], emul_log);
    end
    if (is_mem_i) begin
      legal_o = legal_o && aligned(vd_i[2:0], emul_log);
    end
    if (is_mem_i && index_i) begin
      legal_o = legal_o &&
          aligned(vs2_i[2:0], $signed({2'b00, ext_i}) - $signed({2'b00, vtype_sew_i}) + lmul_log);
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
      if (!wide_vs2_i && same_group(vd_i, vs2_i, wide_log) && !top_part(vs2_i, wide_log, lmul_log)) begin
        legal_o = 1'b0;
      end
      if (vs1_vec_i && same_group(vd_i, vs1_i, wide_log) && !top_part(vs1_i, wide_log, lmul_log)) begin
        legal_o = 1'b0;
      end
    end

    // narrowing: the destination may overlap only the bottom of the source
    if (narrow_check_i && same_group(vs2_i, vd_i, wide_log) && (vd_i != vs2_i)) begin
      legal_o = 1'b0;
    end

    // mask results: the destination may overlap only the bottom of a source
    if ((cls_i == NK_VC_MASKOUT) && (lmul_log > 0)) begin
      if (same_group(vs2_i, vd_i, lmul_log) && (vd_i != vs2_i)) begin
        legal_o = 1'b0;
      end
      if (vs1_vec_i && same_group(vs1_i, vd_i, lmul_log) && (vd_i != vs1_i)) begin
        legal_o = 1'b0;
      end
    end

    if (needs_vstart0_i && (vstart_i != {NK_VSTART_W{1'b0}})) begin
      legal_o = 1'b0;
    end
  end

endmodule

// ============================================================================
// nk_vseq_step.v : next micro-operation of an issuing slot
// ============================================================================

module nk_vseq_step #(
    parameter UNIT = 0
) (
    cls_i,
    op_i,
    sew_i,
    vd_i,
    vs1_i,
    vs2_i,
    vs1_vec_i,
    ext_i,
    vstart_i,
    group_end_i,
    src_words_i,
    slide_groups_i,
    slide_rest_i,
    slide_elems_i,
    slide_vstart_i,
    last_group_i,
    last_pos_i,
    dst_lo_i,
    dst_hi_i,
    src1_hi_i,
    src2_lo_i,
    src2_hi_i,
    group_i,
    part_i,
    started_i,
    dst_o,
    src1_o,
    src2_o,
    dst_pair_o,
    reads1_o,
    reads2_o,
    reads2_pair_o,
    writes_o,
    guard_o,
    guard_word_o,
    first_o,
    fresh_o,
    lane_last_o,
    src1_valid_o,
    src2_valid_o,
    insert_o,
    part_o,
    shift_o,
    insert_pos_o,
    vstart_o,
    mask_index_o,
    last_o,
    step_o,
    written_o,
    read1_o,
    read2_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam PTR_W = NK_VS_PTR_W;
  localparam GROUPS_W = NK_VS_GROUPS_W;

  input wire [3:0] cls_i;
  input wire [6:0] op_i;
  input wire [1:0] sew_i;
  input wire [4:0] vd_i;
  input wire [4:0] vs1_i;
  input wire [4:0] vs2_i;
  input wire vs1_vec_i;
  input wire [1:0] ext_i;
  input wire [NK_VSTART_W-1:0] vstart_i;
  input wire [GROUPS_W-1:0] group_end_i;
  input wire [GROUPS_W-1:0] src_words_i;
  input wire [GROUPS_W-1:0] slide_groups_i;
  input wire [GROUPS_W-1:0] slide_rest_i;
  input wire [GROUPS_W-1:0] slide_elems_i;
  input wire [NK_VSTART_W-1:0] slide_vstart_i;
  input wire [GROUPS_W-1:0] last_group_i;
  input wire [NK_XL_SHIFT_W-1:0] last_pos_i;
  input wire [PTR_W-1:0] dst_lo_i;
  input wire [PTR_W-1:0] dst_hi_i;
  input wire [PTR_W-1:0] src1_hi_i;
  input wire [PTR_W-1:0] src2_lo_i;
  input wire [PTR_W-1:0] src2_hi_i;
  input wire [GROUPS_W-1:0] group_i;
  input wire part_i;
  input wire started_i;
  output reg [PTR_W-1:0] dst_o;
  output reg [PTR_W-1:0] src1_o;
  output reg [PTR_W-1:0] src2_o;
  output reg dst_pair_o;
  output reg reads1_o;
  output reg reads2_o;
  output reg reads2_pair_o;
  output reg writes_o;
  output reg guard_o;
  output wire [PTR_W-1:0] guard_word_o;
  output reg first_o;
  output wire fresh_o;
  output reg lane_last_o;
  output reg src1_valid_o;
  output reg src2_valid_o;
  output reg insert_o;
  output reg [NK_LN_PART_W-1:0] part_o;
  output reg [NK_XL_SHIFT_W-1:0] shift_o;
  output reg [NK_XL_SHIFT_W-1:0] insert_pos_o;
  output reg [NK_VSTART_W-1:0] vstart_o;
  output reg [NK_LN_MIDX_W-1:0] mask_index_o;
  output reg last_o;
  output reg step_o;
  output reg [PTR_W-1:0] written_o;
  output reg [PTR_W-1:0] read1_o;
  output reg [PTR_W-1:0] read2_o;

  function automatic [PTR_W-1:0] base_word;
    input [4:0] vreg;
    input [GROUPS_W-1:0] offset;
    begin
      base_word = {vreg, 1'b0} + {2'd0, offset};
    end
  endfunction

  assign fresh_o = !started_i;
  assign guard_word_o = {1'b0, vd_i, 1'b0};

  wire [GROUPS_W-1:0] group_next = group_i + 1'b1;
  wire [2:0] per_word = 3'd3 - {1'b0, sew_i};
  wire [6:0] mask_run = (7'd1 << (3'd3 + {1'b0, sew_i})) - 1'b1;
  wire slide_down = !op_i[NK_VOP_SLIDE_UP];
  wire slide_one = op_i[NK_VOP_SLIDE_ONE];
  wire [NK_XL_OP_W-1:0] xl_op = op_i[NK_XL_OP_W-1:0];

  reg [GROUPS_W:0] src_a;
  reg [GROUPS_W:0] src_b;

  always @(*) begin
    dst_o         = base_word(vd_i, group_i);
    src1_o        = base_word(vs1_i, group_i);
    src2_o        = base_word(vs2_i, group_i);
    dst_pair_o    = 1'b0;
    reads1_o      = vs1_vec_i;
    reads2_o      = 1'b1;
    reads2_pair_o = 1'b0;
    writes_o      = 1'b1;
    guard_o       = 1'b0;
    first_o       = 1'b1;
    lane_last_o   = 1'b1;
    src1_valid_o  = 1'b1;
    src2_valid_o  = 1'b1;
    insert_o      = 1'b0;
    part_o        = {NK_LN_PART_W{1'b0}};
    shift_o       = {NK_XL_SHIFT_W{1'b0}};
    insert_pos_o  = {NK_XL_SHIFT_W{1'b0}};
    vstart_o      = vstart_i;
    mask_index_o  = {2'd0, group_i} << per_word;
    last_o        = group_next >= group_end_i;
    step_o        = 1'b1;
    written_o     = dst_o + 1'b1;
    read1_o       = src1_o + 1'b1;
    read2_o       = src2_o + 1'b1;
    src_a         = {1'b0, group_i};
    src_b         = {1'b0, group_i};

    case (cls_i)
      NK_VC_WIDEN, NK_VC_WIDEW: begin
        if (UNIT == NK_VU_ALU) begin
          src1_o    = base_word(vs1_i, group_i >> 1);
          part_o = {2'd0, group_i[0]};
          mask_index_o = {2'd0, group_i} << (per_word - 1'b1);
          read1_o = base_word(vs1_i, group_next >> 1);
          if (cls_i == NK_VC_WIDEN) begin
            src2_o  = base_word(vs2_i, group_i >> 1);
            read2_o = base_word(vs2_i, group_next >> 1);
          end
        end
      end
      NK_VC_WMAC: begin
        if (UNIT == NK_VU_MAC) begin
          dst_o = base_word(vd_i, {group_i[GROUPS_W-2:0], 1'b0});
          dst_pair_o = 1'b1;
          written_o = dst_o + 7'd2;
        end
      end
      NK_VC_NARROW: begin
        if (UNIT == NK_VU_ALU) begin
          src2_o       = base_word(vs2_i, {group_i[GROUPS_W-2:0], part_i});
          part_o       = {2'd0, part_i};
          first_o      = !part_i;
          lane_last_o  = part_i;
          mask_index_o = ({2'd0, group_i} << per_word) + ({6'd0, part_i} << (per_word - 1'b1));
          last_o       = last_o && part_i;
          step_o       = part_i;
          writes_o     = part_i;
          written_o    = part_i ? dst_o + 1'b1 : dst_o;
          read1_o      = part_i ? src1_o + 1'b1 : src1_o;
          read2_o      = src2_o + 1'b1;
        end
      end
      NK_VC_EXT: begin
        if (UNIT == NK_VU_ALU) begin
          src2_o  = base_word(vs2_i, group_i >> ext_i);
          part_o  = group_i[2:0] & ((3'd1 << ext_i) - 1'b1);
          read2_o = base_word(vs2_i, group_next >> ext_i);
        end
      end
      NK_VC_MASKOUT: begin
        if (UNIT == NK_VU_ALU) begin
          // one mask word takes 2^(3 + SEW code) micro-operations
          dst_o       = base_word(vd_i, group_i >> (3'd3 + {1'b0, sew_i}));
          first_o     = ({2'd0, group_i} & mask_run) == 7'd0;
          lane_last_o = last_o || (({2'd0, group_next} & mask_run) == 7'd0);
          written_o   = dst_hi_i;
        end
      end
      NK_VC_MASKLOG: begin
        if (UNIT == NK_VU_ALU) begin
          mask_index_o = {group_i[0], 6'd0};
        end
      end
      NK_VC_RED, NK_VC_WRED: begin
        if (UNIT == NK_VU_ALU) begin
          // Accumulation steps, vs1 element 0 seeding the first. Each step
          // also needs vd[0] free to write, so the final step that writes it
          // later finds it free without a check of its own.
          writes_o = 1'b0;
          guard_o  = 1'b1;
          src1_o   = {1'b0, vs1_i, 1'b0};
          read1_o  = src1_hi_i;
          first_o  = !started_i;
          if (cls_i == NK_VC_WRED) begin
            part_o = {2'd0, part_i};
            mask_index_o = ({2'd0, group_i} << per_word) + ({6'd0, part_i} << (per_word - 1'b1));
            first_o = first_o && !part_i;
            last_o = last_o && part_i;
            step_o = part_i;
            read2_o = part_i ? src2_o + 1'b1 : src2_o;
          end
          lane_last_o = last_o;
          written_o   = dst_lo_i;
        end
      end
      NK_VC_XSCALAR: begin
        if (UNIT == NK_VU_XL) begin
          writes_o      = 1'b0;
          src2_o        = {1'b0, vs2_i, 1'b0};
          reads2_pair_o = xl_op != NK_XL_MVXS;
          read2_o       = src2_hi_i;
        end
      end
      NK_VC_MVSX: begin
        if (UNIT == NK_VU_ALU) begin
          reads2_o = 1'b0;
        end
      end
      NK_VC_SINGLE: begin
        reads2_o = !((UNIT == NK_VU_ALU) && ((op_i == NK_ALU_ID) || (op_i == NK_ALU_MV)));
      end
      NK_VC_RESHUF: begin
        if (UNIT == NK_VU_XL) begin
          src1_o = dst_o;
          src2_o = dst_o;
        end
      end
      NK_VC_XLOP: begin
        if (UNIT == NK_VU_XL) begin
          if (xl_op != NK_XL_SLIDE) begin
            // viota and the set-before-first family read both mask words
            src2_o        = {1'b0, vs2_i, 1'b0};
            reads2_pair_o = 1'b1;
            read2_o       = last_o ? src2_hi_i : src2_lo_i;
            dst_pair_o    = xl_op != NK_XL_IOTA;
            written_o     = dst_pair_o ? dst_hi_i : dst_o + 1'b1;
          end else begin
            // source groups of destination group u for an offset of whole
            // groups plus a rest in elements
            if (slide_down) begin
              src_a   = {1'b0, group_i} + {1'b0, slide_groups_i};
              src_b   = src_a + 1'b1;
              shift_o = slide_rest_i;
            end else if (slide_rest_i == {GROUPS_W{1'b0}}) begin
              src_a = {1'b0, group_i} - {1'b0, slide_groups_i};
              src_b = src_a;
            end else begin
              src_a   = {1'b0, group_i} - {1'b0, slide_groups_i} - 1'b1;
              src_b   = src_a + 1'b1;
              shift_o = slide_elems_i - slide_rest_i;
            end
            src1_valid_o = !src_a[GROUPS_W] && (src_a[GROUPS_W-1:0] < src_words_i);
            src2_valid_o = !src_b[GROUPS_W] && (src_b[GROUPS_W-1:0] < src_words_i)
                && !(!slide_down && (slide_rest_i == {GROUPS_W{1'b0}}));
            src1_o = base_word(vs2_i, src_a[GROUPS_W-1:0]);
            src2_o = base_word(vs2_i, src_b[GROUPS_W-1:0]);
            reads1_o = src1_valid_o;
            reads2_o = src2_valid_o;
            // The next group reads src_b again as its src_a, so the done
            // releases the source words up to src_a only.
            read2_o = src1_valid_o ? src1_o + 1'b1 : {PTR_W{1'b0}};
            vstart_o = slide_vstart_i;
            if (slide_one) begin
              insert_o     = slide_down ? (group_i == last_group_i) : (group_i == {GROUPS_W{1'b0}});
              insert_pos_o = slide_down ? last_pos_i : {NK_XL_SHIFT_W{1'b0}};
            end
          end
        end
      end
      default: begin
      end
    endcase

    first_o = first_o || !started_i;
  end

endmodule

// ============================================================================
// nk_vseq_head.v : EEW record and decode of the queue head
// ============================================================================

module nk_vseq_head (
    clk_i,
    rst_ni,
    head_unit_i,
    head_cls_i,
    head_op_i,
    head_sew_i,
    head_emul_i,
    head_vd_i,
    head_vs1_i,
    head_vs2_i,
    head_vm_i,
    head_vs1_vec_i,
    head_scalar_i,
    head_ext_i,
    head_vl_i,
    head_vstart_i,
    head_store_i,
    head_mode_i,
    head_overlap_i,
    head_go_i,
    conv_go_i,
    deferred_i,
    staged_i,
    conv_need_o,
    conv_scratch_o,
    defer_need_o,
    defer_reg_o,
    defer_regs_o,
    defer_reads_o,
    defer_from_o,
    defer_from_mask_o,
    defer_to_o,
    defer_to_mask_o,
    defer_first_o,
    defer_shift_o,
    defer_scratch_o,
    defer_scratch_last_o,
    defer_tail_o,
    defer_v0_o,
    v0_from_o,
    v0_from_mask_o,
    conv_reg_o,
    conv_to_sew_o,
    conv_to_mask_o,
    conv_from_o,
    conv_from_mask_o,
    dst_sew_o,
    dst_layout_sew_o,
    dst_regs_o,
    src2_regs_o,
    group_first_o,
    group_end_o,
    dst_lo_o,
    dst_hi_o,
    src1_lo_o,
    src1_hi_o,
    src2_lo_o,
    src2_hi_o,
    end_write_o,
    slide_groups_o,
    slide_rest_o,
    slide_elems_o,
    slide_vstart_o,
    last_group_o,
    last_pos_o,
    mem_layouts_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam PTR_W = NK_VS_PTR_W;
  localparam GROUPS_W = NK_VS_GROUPS_W;
  localparam OFF_W = NK_VS_OFF_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [1:0] head_unit_i;
  input wire [3:0] head_cls_i;
  input wire [6:0] head_op_i;
  input wire [1:0] head_sew_i;
  input wire [2:0] head_emul_i;
  input wire [4:0] head_vd_i;
  input wire [4:0] head_vs1_i;
  input wire [4:0] head_vs2_i;
  input wire head_vm_i;
  input wire head_vs1_vec_i;
  input wire [63:0] head_scalar_i;
  input wire [1:0] head_ext_i;
  input wire [NK_VL_W-1:0] head_vl_i;
  input wire [NK_VSTART_W-1:0] head_vstart_i;
  input wire head_store_i;
  input wire [2:0] head_mode_i;
  input wire [NK_VOVL_W-1:0] head_overlap_i;
  input wire head_go_i;
  input wire conv_go_i;
  input wire deferred_i;
  input wire staged_i;
  output reg conv_need_o;
  output reg conv_scratch_o;
  output reg defer_need_o;
  output wire [4:0] defer_reg_o;
  output wire [3:0] defer_regs_o;
  output wire defer_reads_o;
  output wire [1:0] defer_from_o;
  output wire defer_from_mask_o;
  output wire [1:0] defer_to_o;
  output wire defer_to_mask_o;
  output reg [GROUPS_W:0] defer_first_o;
  output reg [1:0] defer_shift_o;
  output reg defer_scratch_o;
  output wire defer_scratch_last_o;
  output wire defer_tail_o;
  output wire defer_v0_o;
  output wire [1:0] v0_from_o;
  output wire v0_from_mask_o;
  output reg [4:0] conv_reg_o;
  output wire [1:0] conv_to_sew_o;
  output wire conv_to_mask_o;
  output wire [1:0] conv_from_o;
  output wire conv_from_mask_o;
  output reg [1:0] dst_sew_o;
  output wire [1:0] dst_layout_sew_o;
  output reg [3:0] dst_regs_o;
  output reg [3:0] src2_regs_o;
  output reg [GROUPS_W-1:0] group_first_o;
  output reg [GROUPS_W-1:0] group_end_o;
  output reg [PTR_W-1:0] dst_lo_o;
  output reg [PTR_W-1:0] dst_hi_o;
  output reg [PTR_W-1:0] src1_lo_o;
  output reg [PTR_W-1:0] src1_hi_o;
  output reg [PTR_W-1:0] src2_lo_o;
  output reg [PTR_W-1:0] src2_hi_o;
  output reg end_write_o;
  output reg [GROUPS_W-1:0] slide_groups_o;
  output reg [GROUPS_W-1:0] slide_rest_o;
  output reg [GROUPS_W-1:0] slide_elems_o;
  output reg [NK_VSTART_W-1:0] slide_vstart_o;
  output reg [GROUPS_W-1:0] last_group_o;
  output reg [GROUPS_W-1:0] last_pos_o;
  output reg [8*3-1:0] mem_layouts_o;

  // layout_q holds the layout each register was last written in (NK_VLAY_NONE
  // after reset, when any layout may be assumed).
  reg [2:0] layout_q[0:NK_VREGS-1];

  reg [2:0] conv_to;
  reg [2:0] dst_layout;
  reg [2:0] src2_layout;
  reg [2:0] src1_layout;
  reg [3:0] src1_regs;
  reg [1:0] loop_sew;
  reg [9:0] low_byte;
  reg [9:0] high_byte;
  reg writes;
  reg partial;
  reg [10:0] full_elems;
  reg in_src2;
  reg in_src1;
  reg in_dst;
  reg split;
  reg seed_split;
  reg narrow_onto;
  reg [2:0] group_reg;
  reg [8*3-1:0] octet_layouts;
  reg [OFF_W-1:0] offset;
  reg [OFF_W-1:0] offset_groups;
  reg [2:0] elems_log;
  reg slide_up;
  reg [NK_VL_W-1:0] last_elem;
  reg [NK_VL_W-1:0] last_groups;
  reg in_mask;
  reg reads_dst;
  reg indexed;
  reg signed [3:0] index_emul;
  reg [3:0] index_regs;
  reg [NK_VREGS-1:0] vd_mask;
  reg [NK_VREGS-1:0] vs1_mask;
  reg [NK_VREGS-1:0] vs2_mask;
  reg [NK_VREGS-1:0] index_mask;
  reg [NK_VREGS-1:0] index_shared;
  reg [4:0] mem_reg;
  reg [4:0] index_align;
  reg seed_link;
  reg ovl_wide;
  reg ovl_vs1;
  reg ovl_mask;
  reg ovl_red;
  reg ovl_v0;
  reg red_v0;
  reg v0_behind;
  reg [4:0] link_reg;
  reg [3:0] link_regs;
  reg [2:0] link_from;
  reg [2:0] link_to;
  reg [GROUPS_W:0] full_groups;
  reg [NK_VREGS-1:0] conv_hit;
  reg [NK_VREGS-1:0] conv_src1;
  reg [NK_VREGS-1:0] conv_src2;
  reg [NK_VREGS-1:0] conv_first;
  reg conv_mask;

  function automatic [3:0] group_regs;
    input [2:0] emul;
    begin
      group_regs = emul[2] ? 4'd1 : (4'd1 << emul[1:0]);
    end
  endfunction

  // A register read at a layout other than its record is converted first,
  // and so is one that is written only in part.
  function automatic needs_conv;
    input [2:0] have;
    input [2:0] want;
    begin
      needs_conv = (have != want) && (have != NK_VLAY_NONE) && (want != NK_VLAY_NONE);
    end
  endfunction

  // a whole-register store unpacks each register in its recorded layout
  function automatic [2:0] store_layout;
    input [2:0] rec;
    begin
      store_layout = (rec == NK_VLAY_NONE) ? 3'd0 : rec;
    end
  endfunction

  // registers of a group of at most eight, cut at the last register
  function automatic [NK_VREGS-1:0] group_mask;
    input [4:0] first;
    input [3:0] count;
    reg [7:0] ones;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        ones[i] = i < count;
      end
      group_mask = {{(NK_VREGS - 8) {1'b0}}, ones} << first;
    end
  endfunction

  always @(*) begin : head_decode
    integer k;

    dst_sew_o   = head_sew_i;
    dst_layout  = {1'b0, head_sew_i};
    src2_layout = {1'b0, head_sew_i};
    src1_layout = {1'b0, head_sew_i};
    dst_regs_o  = group_regs(head_emul_i);
    src2_regs_o = group_regs(head_emul_i);
    src1_regs   = group_regs(head_emul_i);
    loop_sew    = head_sew_i;
    writes      = 1'b1;
    end_write_o = 1'b0;
    offset      = (head_scalar_i[63:OFF_W-1] != 0) ? {OFF_W{1'b1}} : head_scalar_i[OFF_W-1:0];
    if ((head_cls_i == NK_VC_XLOP) && head_op_i[NK_VOP_SLIDE_ONE]) begin
      offset = {{(OFF_W - 1) {1'b0}}, 1'b1};
    end

    case (head_cls_i)
      NK_VC_WIDEN, NK_VC_WIDEW, NK_VC_WMAC: begin
        dst_sew_o   = head_sew_i + 1'b1;
        dst_layout  = {1'b0, head_sew_i + 1'b1};
        src2_regs_o = group_regs(head_emul_i - 1'b1);
        src1_regs   = src2_regs_o;
        if (head_cls_i == NK_VC_WIDEW) begin
          src2_layout = dst_layout;
          src2_regs_o = dst_regs_o;
        end
        loop_sew = (head_cls_i == NK_VC_WMAC) ? head_sew_i : head_sew_i + 1'b1;
      end
      NK_VC_NARROW: begin
        src2_layout = {1'b0, head_sew_i + 1'b1};
        src2_regs_o = group_regs(head_emul_i + 1'b1);
      end
      NK_VC_EXT: begin
        src2_layout = {1'b0, head_sew_i - head_ext_i};
        src2_regs_o = group_regs(head_emul_i - {1'b0, head_ext_i});
      end
      NK_VC_MASKOUT, NK_VC_MASKLOG: begin
        dst_layout  = NK_VLAY_MASK;
        dst_regs_o  = 4'd1;
        end_write_o = 1'b1;
        if (head_cls_i == NK_VC_MASKLOG) begin
          src2_layout = NK_VLAY_MASK;
          src1_layout = NK_VLAY_MASK;
          src2_regs_o = 4'd1;
          src1_regs   = 4'd1;
        end
      end
      NK_VC_RED, NK_VC_WRED: begin
        dst_regs_o  = 4'd1;
        src1_regs   = 4'd1;
        end_write_o = 1'b1;
        if (head_cls_i == NK_VC_WRED) begin
          dst_sew_o   = head_sew_i + 1'b1;
          dst_layout  = {1'b0, head_sew_i + 1'b1};
          src1_layout = dst_layout;
        end
      end
      NK_VC_XSCALAR: begin
        writes = 1'b0;
        src2_layout = (head_op_i[NK_XL_OP_W-1:0] == NK_XL_MVXS) ? {1'b0, head_sew_i} : NK_VLAY_MASK;
        src2_regs_o = 4'd1;
      end
      NK_VC_MVSX: begin
        dst_regs_o = 4'd1;
      end
      NK_VC_XLOP: begin
        if (head_op_i[NK_XL_OP_W-1:0] != NK_XL_SLIDE) begin
          src2_layout = NK_VLAY_MASK;
          src2_regs_o = 4'd1;
          if (head_op_i[NK_XL_OP_W-1:0] != NK_XL_IOTA) begin
            dst_layout  = NK_VLAY_MASK;
            dst_regs_o  = 4'd1;
            end_write_o = 1'b1;
          end
        end
      end
      NK_VC_WHOLE: begin
        src2_layout = layout_q[head_vs2_i];
        dst_layout  = layout_q[head_vs2_i];
      end
      // vlm.v writes its bytes in the EEW 8 layout. In the mask layout one
      // VRF byte holds bits of four memory bytes, so a byte enable could not
      // leave the mask bits past evl undisturbed.
      NK_VC_MEM: begin
        writes = !head_store_i;
        dst_layout = ((head_mode_i == NK_VMODE_MASK) && head_store_i) ? NK_VLAY_MASK
                                                                       : {1'b0, head_sew_i};
        src2_layout = dst_layout;
        src1_layout = {1'b0, head_ext_i};
      end
      default: begin
      end
    endcase

    // words touched, from vstart and vl at the loop EEW
    low_byte  = {1'b0, head_vstart_i} << loop_sew;
    high_byte = head_vl_i << loop_sew;
    if ((head_cls_i == NK_VC_WHOLE) || ((head_cls_i == NK_VC_MEM) && (head_mode_i == NK_VMODE_WHOLE))) begin
      high_byte = {dst_regs_o, 6'd0};
    end
    group_first_o = low_byte[9:5];
    group_end_o = (high_byte > low_byte) ? high_byte[9:5] + {4'd0, high_byte[4:0] != 5'd0} : group_first_o;
    case (head_cls_i)
      NK_VC_MASKLOG: begin
        group_first_o = 5'd0;
        group_end_o   = (head_vl_i > 10'd256) ? 5'd2 : 5'd1;
      end
      NK_VC_XSCALAR: begin
        group_first_o = 5'd0;
        group_end_o   = 5'd1;
      end
      // vmv.s.x writes element 0 whenever vstart is below vl
      NK_VC_MVSX: begin
        group_first_o = 5'd0;
        group_end_o   = ({1'b0, head_vstart_i} < head_vl_i) ? 5'd1 : 5'd0;
      end
      NK_VC_XLOP: begin
        group_first_o = 5'd0;
        if ((head_op_i[NK_XL_OP_W-1:0] != NK_XL_SLIDE) && (head_op_i[NK_XL_OP_W-1:0] != NK_XL_IOTA)) begin
          group_end_o = (head_vl_i != 0) ? 5'd1 : 5'd0;
        end
      end
      default: begin
      end
    endcase

    // A slide by q groups plus r elements reads source groups u + q and
    // u + q + 1 (down) or u - q - 1 and u - q (up). Elements below the offset
    // of a slide up are left alone, and one whose offset reaches vl writes
    // nothing.
    elems_log = 3'd5 - {1'b0, head_sew_i};
    slide_elems_o = 5'd1 << elems_log;
    offset_groups = offset >> elems_log;
    slide_groups_o = (offset_groups[OFF_W-1:GROUPS_W] != 0) ? {GROUPS_W{1'b1}}
                                                           : offset_groups[GROUPS_W-1:0];
    slide_rest_o = offset[GROUPS_W-1:0] & (slide_elems_o - 1'b1);
    slide_up       = (head_cls_i == NK_VC_XLOP) && (head_op_i[NK_XL_OP_W-1:0] == NK_XL_SLIDE)
                  && head_op_i[NK_VOP_SLIDE_UP] && !head_op_i[NK_VOP_SLIDE_ONE];
    slide_vstart_o = head_vstart_i;
    if (slide_up && (offset > {1'b0, head_vstart_i})) begin
      slide_vstart_o = offset[NK_VSTART_W-1:0];
    end
    if (slide_up && (offset >= head_vl_i)) begin
      group_end_o = group_first_o;
    end
    last_elem = head_vl_i - 1'b1;
    last_groups = last_elem >> elems_log;
    last_group_o = (last_groups[NK_VL_W-1:GROUPS_W] != 0) ? {GROUPS_W{1'b1}}
                                                         : last_groups[GROUPS_W-1:0];
    last_pos_o = last_elem[GROUPS_W-1:0] & (slide_elems_o - 1'b1);

    // hazard ranges in absolute words
    dst_lo_o = {1'b0, head_vd_i, 1'b0};
    dst_hi_o = {1'b0, head_vd_i, 1'b0} + {2'd0, dst_regs_o, 1'b0};
    src2_lo_o = {1'b0, head_vs2_i, 1'b0};
    src2_hi_o = {1'b0, head_vs2_i, 1'b0} + {2'd0, src2_regs_o, 1'b0};
    src1_lo_o = {1'b0, head_vs1_i, 1'b0};
    src1_hi_o = head_vs1_vec_i ? {1'b0, head_vs1_i, 1'b0} + {2'd0, src1_regs, 1'b0} : {1'b0, head_vs1_i, 1'b0};
    // The index register of an indexed access is read as source 1, at
    // the index EEW that ext carries.
    indexed = (head_cls_i == NK_VC_MEM) && (head_mode_i == NK_VMODE_INDEX);
    index_emul = $signed({2'b00, head_ext_i}) - $signed({2'b00, head_sew_i}) +
        $signed({head_emul_i[2], head_emul_i});
    index_regs = (index_emul <= 0) ? 4'd1 : (4'd1 << index_emul[1:0]);
    if (head_cls_i == NK_VC_MEM) begin
      src2_lo_o = head_store_i ? {1'b0, head_vd_i, 1'b0} : 7'd0;
      src2_hi_o = head_store_i ? dst_hi_o : 7'd0;
      src1_lo_o = indexed ? {1'b0, head_vs2_i, 1'b0} : 7'd0;
      src1_hi_o = indexed ? {1'b0, head_vs2_i, 1'b0} + {2'd0, index_regs, 1'b0} : 7'd0;
    end
    // vid.v and the unmasked vmv.v.* carry vs2 = 0 without reading it
    if ((head_cls_i == NK_VC_MVSX) || ((head_cls_i == NK_VC_SINGLE) && (head_unit_i == NK_VU_ALU)
        && ((head_op_i == NK_ALU_ID) || (head_op_i == NK_ALU_MV)))) begin
      src2_lo_o   = 7'd0;
      src2_hi_o   = 7'd0;
      src2_regs_o = 4'd0;
    end
    if (!writes) begin
      dst_hi_o = dst_lo_o;
    end

    // partial writes keep old elements, which need the new layout first
    full_elems = (11'd64 >> dst_sew_o) << (head_emul_i[2] ? 2'd0 : head_emul_i[1:0]);
    partial = !head_vm_i || (head_vstart_i != 0) || ({1'b0, head_vl_i} != full_elems) || head_emul_i[2]
              || (head_cls_i == NK_VC_MVSX) || (head_cls_i == NK_VC_RED) || (head_cls_i == NK_VC_WRED)
              || (dst_layout == NK_VLAY_MASK) || (slide_up && (offset != {OFF_W{1'b0}}));
    if ((head_cls_i == NK_VC_WHOLE) || ((head_cls_i == NK_VC_MEM) && (head_mode_i == NK_VMODE_WHOLE))) begin
      partial = head_vstart_i != 0;
    end

    // multiply-accumulate forms read the old destination
    reads_dst = (head_unit_i == NK_VU_MAC)
              && (((head_cls_i == NK_VC_SINGLE) && (head_op_i >= NK_MAC_MACC) && (head_op_i <= NK_MAC_NMSUB))
                  || ((head_cls_i == NK_VC_WMAC) && (head_op_i >= NK_MAC_WMACCU)));

    // First register that needs a conversion. A register that is read as
    // well is only ever converted to its read layout, and v0 read as data
    // by a masked instruction keeps its data layout. A whole-register move
    // first brings its source group to the layout of the group's first
    // register, which the destination then records.
    //
    // Two cases take a deferred reshuffle that runs alongside the
    // instruction. A narrowing written in part onto the low part of its own
    // source reads the group in the source layout, and its destination is
    // converted word by word behind the reads. The vs1 of vwredsum inside
    // its vs2 group is brought to the wide layout for the seed, which the
    // first step takes, and back before any later step reads it.
    seed_split = (head_cls_i == NK_VC_WRED) && (head_vstart_i == 0) && (head_vs1_i != head_vs2_i) &&
        (head_vs1_i != head_vd_i);

    // A masked reduction into v0 reads v0 as its mask in every accumulation
    // step and writes element 0 only in the final one. v0 keeps the mask
    // layout for the steps and takes the destination layout in a deferred
    // reshuffle behind them, as vd of vwredsum does in its vs2 group.
    // Converting it up front for the write would undo the mask conversion.
    red_v0 = !head_vm_i && ((head_cls_i == NK_VC_RED) || (head_cls_i == NK_VC_WRED)) && (head_vd_i == 5'd0) &&
        (head_overlap_i == NK_VOVL_NONE);
    narrow_onto = head_cls_i == NK_VC_NARROW;
    vd_mask = group_mask(head_vd_i, dst_regs_o);
    vs1_mask = group_mask(head_vs1_i, src1_regs);
    vs2_mask = group_mask(head_vs2_i, src2_regs_o);
    index_mask = group_mask(head_vs2_i, index_regs);

    // An indexed load may share registers with its index group at another
    // EEW. Those registers keep their record, which is the index layout,
    // and nk_vlsu places the loaded bytes in it, so the unread indices and
    // the undisturbed bytes never move and a restart from vstart finds both
    // as they were. Register k of the destination group is vd | k, because
    // the group is aligned.
    index_shared = (indexed && !head_store_i) ? (vd_mask & index_mask) : {NK_VREGS{1'b0}};
    index_align = ~({1'b0, index_regs} - 5'd1);
    defer_need_o = 1'b0;
    conv_mask = 1'b0;
    for (k = 0; k < NK_VREGS; k = k + 1) begin
      in_src2 = vs2_mask[k] && (head_cls_i != NK_VC_MVSX);
      if (head_cls_i == NK_VC_MEM) begin
        in_src2 = head_store_i && (head_mode_i != NK_VMODE_WHOLE) && vd_mask[k];
      end
      in_src1 = (head_vs1_vec_i && vs1_mask[k]) || (indexed && index_mask[k]);
      if (staged_i && (k == 0)) begin
        in_src1 = 1'b0;
        in_src2 = 1'b0;
      end
      in_dst  = writes && (partial || reads_dst) && vd_mask[k] && (head_cls_i != NK_VC_WHOLE) && !red_v0;
      in_mask = !head_vm_i && (k == 0);
      split   = seed_split && in_src1 && in_src2;
      conv_src1[k] = in_src1 && (!in_src2 || split) && needs_conv(layout_q[k], src1_layout);
      conv_src2[k] = in_src2 && !split && needs_conv(layout_q[k], src2_layout);
      conv_hit[k] = conv_src1[k] || conv_src2[k] ||
          (in_dst && !in_src1 && !in_src2 && needs_conv(layout_q[k], dst_layout));
      if (in_mask && !in_src1 && !in_src2 && needs_conv(layout_q[k], NK_VLAY_MASK)) begin
        conv_mask   = 1'b1;
        conv_hit[k] = 1'b1;
      end
      if (narrow_onto && in_dst && in_src2 && needs_conv(layout_q[k], dst_layout)) begin
        defer_need_o = 1'b1;
      end
      if (split && needs_conv(layout_q[k], src2_layout)) begin
        defer_need_o = 1'b1;
      end
    end

    // The lowest register that needs a conversion goes first. At one
    // register a read layout wins over the mask layout, and that over the
    // destination layout.
    conv_first  = conv_hit & (~conv_hit + 1'b1);
    conv_need_o = conv_hit != {NK_VREGS{1'b0}};
    conv_reg_o  = 5'd0;
    for (k = 0; k < NK_VREGS; k = k + 1) begin
      conv_reg_o = conv_reg_o | ({5{conv_first[k]}} & k[4:0]);
    end
    conv_to = 3'd0;
    if ((conv_first & conv_src2) != {NK_VREGS{1'b0}}) begin
      conv_to = src2_layout;
    end else if ((conv_first & conv_src1) != {NK_VREGS{1'b0}}) begin
      conv_to = src1_layout;
    end else if (conv_first[0] && conv_mask) begin
      conv_to = NK_VLAY_MASK;
    end else if (conv_need_o) begin
      conv_to = dst_layout;
    end

    // A widening with its source in the top of vd, a mask result onto its
    // own source and vwredsum with vd in vs2 take a deferred reshuffle of the
    // overlapping register, after every conversion above. A masked
    // instruction that reads v0 as data first copies v0 into the scratch
    // words in its data layout, and v0 then takes the mask layout.
    ovl_wide = (head_overlap_i == NK_VOVL_WIDE2) || (head_overlap_i == NK_VOVL_WIDE1);
    ovl_mask = (head_overlap_i == NK_VOVL_MASK2) || (head_overlap_i == NK_VOVL_MASK1);
    seed_link = seed_split && ((vs1_mask & vs2_mask) != {NK_VREGS{1'b0}});
    ovl_red = (head_overlap_i == NK_VOVL_WRED) && !seed_link;
    ovl_v0 = (head_overlap_i == NK_VOVL_V0S2) || (head_overlap_i == NK_VOVL_V0S1);
    ovl_vs1  = (head_overlap_i == NK_VOVL_WIDE1) || (head_overlap_i == NK_VOVL_MASK1) ||
        (head_overlap_i == NK_VOVL_V0S1);
    if ((ovl_wide && (partial || reads_dst)) || ovl_mask || ovl_red ||
        (red_v0 && needs_conv(layout_q[0], dst_layout))) begin
      defer_need_o = 1'b1;
    end

    // A masked vwredsum into v0 whose vs1 lies in vs2 needs both the vs1
    // link and the conversion of v0 behind its steps. The link takes vs1,
    // and v0 gets a second reshuffle that waits for every step.
    v0_behind = red_v0 && seed_link && needs_conv(layout_q[0], dst_layout);
    conv_scratch_o = 1'b0;
    if (ovl_v0 && !staged_i) begin
      conv_need_o    = 1'b1;
      conv_scratch_o = 1'b1;
      conv_reg_o     = 5'd0;
      conv_to        = ovl_vs1 ? src1_layout : src2_layout;
    end

    // linked reshuffle: register range, layouts and release schedule
    link_reg  = head_vd_i;
    link_regs = dst_regs_o;
    link_from = src2_layout;
    link_to   = dst_layout;
    if (seed_link) begin
      link_reg  = head_vs1_i;
      link_regs = 4'd1;
      link_from = src1_layout;
      link_to   = src2_layout;
    end else if (ovl_wide) begin
      link_reg  = ovl_vs1 ? head_vs1_i : head_vs2_i;
      link_regs = ovl_vs1 ? src1_regs : src2_regs_o;
      link_from = ovl_vs1 ? src1_layout : src2_layout;
    end else if (ovl_mask) begin
      link_from = ovl_vs1 ? src1_layout : src2_layout;
    end else if (red_v0) begin
      link_from = layout_q[0];
    end

    // Word w of the range is released once (first + done) >> shift exceeds
    // w, where done counts the completed micro-operations of the
    // instruction. The last word of a widening, or the first mask word,
    // is read and written by one micro-operation, so it is converted into
    // a scratch word instead whenever that micro-operation is issued.
    full_groups = (head_unit_i == NK_VU_MAC) ? {1'b0, src2_regs_o, 1'b0} : {1'b0, dst_regs_o, 1'b0};
    defer_first_o = {1'b0, group_first_o};
    defer_shift_o = 2'd0;
    defer_scratch_o = 1'b0;
    if (seed_link) begin
      defer_first_o = {(GROUPS_W + 1) {1'b0}};
    end else if (narrow_onto) begin
      defer_first_o = {group_first_o, 1'b0};
    end else if (ovl_wide) begin
      if (head_unit_i == NK_VU_ALU) begin
        defer_shift_o = (head_cls_i == NK_VC_EXT) ? head_ext_i : 2'd1;
      end
      defer_scratch_o = (group_first_o < group_end_o) && ({1'b0, group_end_o} == full_groups);
    end else if (ovl_mask) begin
      defer_scratch_o = (group_first_o < group_end_o) &&
          ({2'd0, group_first_o} < (7'd8 << head_sew_i));
    end

    // A whole-register store unpacks each register in its recorded layout.
    // The group of 2^n registers starts on a multiple of 2^n, so register k
    // of it keeps the upper bits of vd and takes its lower bits from k.
    // The eight records of vd's aligned octet are selected once.
    for (k = 0; k < 8; k = k + 1) begin
      octet_layouts[3*k+:3] = layout_q[{head_vd_i[4:3], k[2:0]}];
    end
    for (k = 0; k < 8; k = k + 1) begin
      if (k >= 4) begin
        group_reg = k[2:0];
      end else if (k >= 2) begin
        group_reg = {head_vd_i[2], k[1:0]};
      end else if (k == 1) begin
        group_reg = {head_vd_i[2:1], 1'b1};
      end else begin
        group_reg = head_vd_i[2:0];
      end
      mem_reg = {head_vd_i[4:3], head_vd_i[2:0] | k[2:0]};
      if (head_store_i && (head_mode_i == NK_VMODE_WHOLE)) begin
        mem_layouts_o[3*k+:3] = store_layout(octet_layouts[3*group_reg+:3]);
      end else if (indexed && !head_store_i && (((mem_reg ^ head_vs2_i) & index_align) == 5'd0)) begin
        mem_layouts_o[3*k+:3] = src1_layout;
      end else begin
        mem_layouts_o[3*k+:3] = dst_layout;
      end
    end
  end

  assign conv_from_o = layout_q[conv_reg_o][1:0];
  assign conv_from_mask_o = layout_q[conv_reg_o] == NK_VLAY_MASK;
  assign conv_to_sew_o = conv_to[1:0];
  assign conv_to_mask_o = conv_to == NK_VLAY_MASK;
  assign dst_layout_sew_o = dst_layout[1:0];
  assign defer_reg_o = link_reg;
  assign defer_regs_o = link_regs;
  assign defer_reads_o = seed_link;
  assign defer_from_o = link_from[1:0];
  assign defer_from_mask_o = link_from == NK_VLAY_MASK;
  assign defer_to_o = link_to[1:0];
  assign defer_to_mask_o = link_to == NK_VLAY_MASK;
  assign defer_scratch_last_o = ovl_wide;
  assign defer_tail_o = ovl_red || (red_v0 && !seed_link);
  assign defer_v0_o = v0_behind;
  assign v0_from_o = layout_q[0][1:0];
  assign v0_from_mask_o = layout_q[0] == NK_VLAY_MASK;

  // ==========================================================================
  // Record updates
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin : layout_state
    integer k;

    if (!rst_ni) begin
      for (k = 0; k < NK_VREGS; k = k + 1) begin
        layout_q[k] <= NK_VLAY_NONE;
      end
    end else begin
      if (conv_go_i && !conv_scratch_o) begin
        layout_q[conv_reg_o] <= conv_to;
      end
      if (head_go_i) begin
        for (k = 0; k < NK_VREGS; k = k + 1) begin
          if (writes && vd_mask[k] && !index_shared[k]) begin
            layout_q[k] <= dst_layout;
          end
        end
        if (deferred_i && seed_link) begin
          layout_q[head_vs1_i] <= src2_layout;
        end
      end
    end
  end

endmodule

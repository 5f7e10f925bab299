// ============================================================================
// nk_vseq_issue.v : vector slots, allocation and completion
// ============================================================================

module nk_vseq_issue (
    clk_i,
    rst_ni,
    head_valid_i,
    head_ready_o,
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
    head_ascalar_i,
    head_scalar_i,
    head_ext_i,
    head_vl_i,
    head_vstart_i,
    head_vxrm_i,
    head_store_i,
    head_mode_i,
    head_overlap_i,
    idle_o,
    sr_valid_o,
    sr_rd_o,
    sr_data_o,
    sr_ready_i,
    lx_valid_o,
    lx_ready_i,
    lx_slot_o,
    lx_vreg_o,
    lx_vm_o,
    lx_layout_o,
    lx_avail_o,
    lx_prog_i,
    lx_done_i,
    alu_valid_o,
    alu_ready_i,
    alu_uop_o,
    mac_valid_o,
    mac_ready_i,
    mac_uop_o,
    xl_valid_o,
    xl_ready_i,
    xl_uop_o,
    alu_done_i,
    mac_done_i,
    xl_done_i,
    xl_done_data_i
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam SLOTS = NK_VS_SLOTS;
  localparam SL_W = NK_VS_SLOT_W;
  localparam WORDS = NK_VS_WORDS;
  localparam PTR_W = NK_VS_PTR_W;
  localparam GROUPS_W = NK_VS_GROUPS_W;
  localparam PORTS = 3;
  localparam LANE_SLOTS = 6;
  localparam MEM_SLOT = 6;
  localparam OUT_W = 5;
  localparam TAIL_INFO_W = 5 + 5 + 5 + 3 + 1 + 2 + NK_VL_W;

  input wire clk_i;
  input wire rst_ni;
  input wire head_valid_i;
  output wire head_ready_o;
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
  input wire head_ascalar_i;
  input wire [63:0] head_scalar_i;
  input wire [1:0] head_ext_i;
  input wire [NK_VL_W-1:0] head_vl_i;
  input wire [NK_VSTART_W-1:0] head_vstart_i;
  input wire [1:0] head_vxrm_i;
  input wire head_store_i;
  input wire [2:0] head_mode_i;
  input wire [NK_VOVL_W-1:0] head_overlap_i;
  output wire idle_o;
  output reg sr_valid_o;
  output reg [4:0] sr_rd_o;
  output reg [63:0] sr_data_o;
  input wire sr_ready_i;
  output reg lx_valid_o;
  input wire lx_ready_i;
  output wire lx_slot_o;
  output reg [4:0] lx_vreg_o;
  output reg lx_vm_o;
  output reg [8*3-1:0] lx_layout_o;
  output reg [2*GROUPS_W-1:0] lx_avail_o;
  input wire [2*GROUPS_W-1:0] lx_prog_i;
  input wire [1:0] lx_done_i;
  output wire alu_valid_o;
  input wire alu_ready_i;
  output wire [NK_LN_UOP_W-1:0] alu_uop_o;
  output wire mac_valid_o;
  input wire mac_ready_i;
  output wire [NK_LN_UOP_W-1:0] mac_uop_o;
  output wire xl_valid_o;
  input wire xl_ready_i;
  output wire [NK_XL_UOP_W-1:0] xl_uop_o;
  input wire alu_done_i;
  input wire mac_done_i;
  input wire xl_done_i;
  input wire [63:0] xl_done_data_i;

  // ==========================================================================
  // EEW record and head decode
  // ==========================================================================

  reg defer_q;
  reg stage_q;
  reg link_q;
  reg link_i_alive_q;
  reg link_r_pick_q;

  wire [SL_W-1:0] link_r_id = {NK_VU_XL, link_r_pick_q};
  wire [SLOTS-1:0] link_r_slot = {{(SLOTS - 1) {1'b0}}, 1'b1} << link_r_id;

  reg v0_link_q;
  reg v0_link_pick_q;

  wire [SL_W-1:0] v0_link_id = {NK_VU_XL, v0_link_pick_q};
  wire [SLOTS-1:0] v0_link_slot = v0_link_q ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << v0_link_id) : {SLOTS{1'b0}};

  wire conv_need;
  wire conv_scratch;
  wire defer_need;
  wire [4:0] defer_reg;
  wire [3:0] defer_regs;
  wire defer_reads;
  wire [1:0] defer_from;
  wire defer_from_mask;
  wire [1:0] defer_to;
  wire defer_to_mask;
  wire [GROUPS_W:0] defer_first;
  wire [1:0] defer_shift;
  wire defer_scratch;
  wire defer_scratch_last;
  wire defer_tail;
  wire defer_v0;
  wire [1:0] v0_from;
  wire v0_from_mask;
  wire [4:0] conv_reg;
  wire [1:0] conv_to;
  wire conv_to_mask;
  wire [1:0] conv_from;
  wire conv_from_mask;
  wire [1:0] head_dst_sew;
  wire [1:0] head_layout_sew;
  wire [3:0] head_dst_regs;
  wire [3:0] head_src2_regs;
  wire [GROUPS_W-1:0] head_group_first;
  wire [GROUPS_W-1:0] head_group_end;
  wire [PTR_W-1:0] head_dst_lo;
  wire [PTR_W-1:0] head_dst_hi;
  wire [PTR_W-1:0] head_src1_lo;
  wire [PTR_W-1:0] head_src1_hi;
  wire [PTR_W-1:0] head_src2_lo;
  wire [PTR_W-1:0] head_src2_hi;
  wire head_end_write;
  wire [GROUPS_W-1:0] head_slide_groups;
  wire [GROUPS_W-1:0] head_slide_rest;
  wire [GROUPS_W-1:0] head_slide_elems;
  wire [NK_VSTART_W-1:0] head_slide_vstart;
  wire [GROUPS_W-1:0] head_last_group;
  wire [GROUPS_W-1:0] head_last_pos;
  wire [8*3-1:0] head_mem_layouts;
  wire conv_go;
  wire head_go;

  nk_vseq_head u_head (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .head_unit_i         (head_unit_i),
      .head_cls_i          (head_cls_i),
      .head_op_i           (head_op_i),
      .head_sew_i          (head_sew_i),
      .head_emul_i         (head_emul_i),
      .head_vd_i           (head_vd_i),
      .head_vs1_i          (head_vs1_i),
      .head_vs2_i          (head_vs2_i),
      .head_vm_i           (head_vm_i),
      .head_vs1_vec_i      (head_vs1_vec_i),
      .head_scalar_i       (head_scalar_i),
      .head_ext_i          (head_ext_i),
      .head_vl_i           (head_vl_i),
      .head_vstart_i       (head_vstart_i),
      .head_store_i        (head_store_i),
      .head_mode_i         (head_mode_i),
      .head_overlap_i      (head_overlap_i),
      .head_go_i           (head_go),
      .conv_go_i           (conv_go),
      .deferred_i          (defer_q),
      .staged_i            (stage_q),
      .conv_need_o         (conv_need),
      .conv_scratch_o      (conv_scratch),
      .defer_need_o        (defer_need),
      .defer_reg_o         (defer_reg),
      .defer_regs_o        (defer_regs),
      .defer_reads_o       (defer_reads),
      .defer_from_o        (defer_from),
      .defer_from_mask_o   (defer_from_mask),
      .defer_to_o          (defer_to),
      .defer_to_mask_o     (defer_to_mask),
      .defer_first_o       (defer_first),
      .defer_shift_o       (defer_shift),
      .defer_scratch_o     (defer_scratch),
      .defer_scratch_last_o(defer_scratch_last),
      .defer_tail_o        (defer_tail),
      .defer_v0_o          (defer_v0),
      .v0_from_o           (v0_from),
      .v0_from_mask_o      (v0_from_mask),
      .conv_reg_o          (conv_reg),
      .conv_to_sew_o       (conv_to),
      .conv_to_mask_o      (conv_to_mask),
      .conv_from_o         (conv_from),
      .conv_from_mask_o    (conv_from_mask),
      .dst_sew_o           (head_dst_sew),
      .dst_layout_sew_o    (head_layout_sew),
      .dst_regs_o          (head_dst_regs),
      .src2_regs_o         (head_src2_regs),
      .group_first_o       (head_group_first),
      .group_end_o         (head_group_end),
      .dst_lo_o            (head_dst_lo),
      .dst_hi_o            (head_dst_hi),
      .src1_lo_o           (head_src1_lo),
      .src1_hi_o           (head_src1_hi),
      .src2_lo_o           (head_src2_lo),
      .src2_hi_o           (head_src2_hi),
      .end_write_o         (head_end_write),
      .slide_groups_o      (head_slide_groups),
      .slide_rest_o        (head_slide_rest),
      .slide_elems_o       (head_slide_elems),
      .slide_vstart_o      (head_slide_vstart),
      .last_group_o        (head_last_group),
      .last_pos_o          (head_last_pos),
      .mem_layouts_o       (head_mem_layouts)
  );

  // ==========================================================================
  // Slot allocation
  // ==========================================================================

  // Slots 2u and 2u + 1 belong to unit u. A new instruction may take the free
  // one while the other is still issuing, so the unit's port moves on to it
  // without a gap.
  reg [SLOTS-1:0] valid_q;
  reg [SLOTS-1:0] issued_q;
  reg [SLOTS-1:0] tail_q;

  // The two scratch words serve one instruction at a time, so a reshuffle
  // that writes them waits until no slot that uses them is left.
  reg [SLOTS-1:0] scratch_user_q;
  wire scratch_busy = |(valid_q & scratch_user_q);

  // An instruction that needs one register in two layouts is preceded by a
  // deferred reshuffle of that register, linked to it through the issue
  // gates below instead of the age order. A masked vwredsum into v0 with
  // its vs1 link takes a second one, of v0, between the link's reshuffle
  // and the instruction.
  wire defer_want = defer_need && !defer_q;
  wire v0_want = defer_v0 && defer_q && !v0_link_q;
  wire [1:0] alloc_unit = (conv_need || defer_want || v0_want) ? NK_VU_XL : head_unit_i;
  wire pair_free_lo = !valid_q[{alloc_unit, 1'b0}];
  wire pair_free_hi = !valid_q[{alloc_unit, 1'b1}];
  wire alloc_pick = !pair_free_lo;
  wire [SL_W-1:0] alloc_slot = {alloc_unit, alloc_pick};
  wire alloc_ok = (pair_free_lo || pair_free_hi) && !((alloc_unit == NK_VU_LSU) && lx_valid_o);
  wire defer_go = head_valid_i && alloc_ok && !conv_need && defer_want && !link_q && !link_i_alive_q &&
      !v0_link_q && !(defer_scratch && scratch_busy);
  wire v0_go = head_valid_i && alloc_ok && !conv_need && v0_want;

  assign head_ready_o = head_valid_i && alloc_ok && !conv_need && !defer_want && !v0_want;
  assign conv_go      = head_valid_i && alloc_ok && conv_need && !(conv_scratch && scratch_busy);
  assign head_go      = head_ready_o;

  wire alloc = conv_go || defer_go || v0_go || head_go;
  wire head_reduces = (head_cls_i == NK_VC_RED) || (head_cls_i == NK_VC_WRED);

  // ---------------------------------------------------------------- payload of the new slot
  reg [3:0] new_cls;
  reg [6:0] new_op;
  reg [1:0] new_sew;
  reg [1:0] new_sew_to;
  reg [4:0] new_vd;
  reg [4:0] new_vs1;
  reg [4:0] new_vs2;
  reg new_vs1_vec;
  reg new_ascalar;
  reg new_vm;
  reg [63:0] new_scalar;
  reg [NK_VL_W-1:0] new_vl;
  reg [NK_VSTART_W-1:0] new_vstart;
  reg new_mask_from;
  reg new_mask_to;
  reg new_end_write;
  reg [GROUPS_W-1:0] new_group_first;
  reg [GROUPS_W-1:0] new_group_end;
  reg [GROUPS_W-1:0] new_src_words;
  reg [PTR_W-1:0] new_dst_lo;
  reg [PTR_W-1:0] new_dst_hi;
  reg [PTR_W-1:0] new_src1_lo;
  reg [PTR_W-1:0] new_src1_hi;
  reg [PTR_W-1:0] new_src2_lo;
  reg [PTR_W-1:0] new_src2_hi;

  // A whole-register move copies vs2 through the A operand of vmv.v.v,
  // because its vs1 field holds the register count and not a source.
  wire head_whole = head_cls_i == NK_VC_WHOLE;

  always @(*) begin
    if (conv_need || defer_want || v0_want) begin
      new_cls         = NK_VC_RESHUF;
      new_op          = {2'b00, NK_XL_RESHUF};
      new_sew         = conv_from;
      new_sew_to      = conv_to;
      new_vd          = conv_reg;
      new_vs1         = conv_reg;
      new_vs2         = conv_reg;
      new_vs1_vec     = 1'b0;
      new_ascalar     = 1'b0;
      new_vm          = 1'b1;
      new_scalar      = 64'd0;
      new_vl          = head_vl_i;
      new_vstart      = {NK_VSTART_W{1'b0}};
      new_mask_from   = conv_from_mask;
      new_mask_to     = conv_to_mask;
      new_end_write   = 1'b0;
      new_group_first = {GROUPS_W{1'b0}};
      new_group_end   = 5'd2;
      new_src_words   = 5'd2;
      new_dst_lo      = {1'b0, conv_reg, 1'b0};
      new_dst_hi      = {1'b0, conv_reg, 1'b0} + 7'd2;
      new_src1_lo     = {PTR_W{1'b0}};
      new_src1_hi     = {PTR_W{1'b0}};
      if (v0_want) begin
        new_sew       = v0_from;
        new_sew_to    = head_layout_sew;
        new_vd        = 5'd0;
        new_vs1       = 5'd0;
        new_vs2       = 5'd0;
        new_mask_from = v0_from_mask;
        new_mask_to   = 1'b0;
        new_dst_lo    = {PTR_W{1'b0}};
        new_dst_hi    = 7'd2;
      end else if (!conv_need) begin
        new_sew       = defer_from;
        new_sew_to    = defer_to;
        new_vd        = defer_reg;
        new_vs1       = defer_reg;
        new_vs2       = defer_reg;
        new_mask_from = defer_from_mask;
        new_mask_to   = defer_to_mask;
        new_group_end = {defer_regs, 1'b0};
        new_src_words = {defer_regs, 1'b0};
        new_dst_lo    = {1'b0, defer_reg, 1'b0};
        new_dst_hi    = {1'b0, defer_reg, 1'b0} + {2'd0, defer_regs, 1'b0};
      end
      new_src2_lo = new_dst_lo;
      new_src2_hi = new_dst_hi;
    end else begin
      new_cls = head_cls_i;
      new_op = head_op_i;
      new_sew = (head_cls_i == NK_VC_WHOLE) ? head_layout_sew : head_sew_i;
      new_sew_to = head_dst_sew;
      new_vd = head_vd_i;
      new_vs1 = head_whole ? head_vs2_i : head_vs1_i;
      new_vs2 = head_vs2_i;
      new_vs1_vec = head_vs1_vec_i || head_reduces || head_whole;
      new_ascalar = head_ascalar_i && !head_whole;
      new_vm = head_vm_i;
      new_scalar = head_scalar_i;
      new_vl        = (head_cls_i == NK_VC_MVSX) ? {{(NK_VL_W - 1) {1'b0}}, head_vl_i != 0} :
                     (head_cls_i == NK_VC_WHOLE) ? {head_dst_regs, 6'd0} >> head_layout_sew : head_vl_i;
      new_vstart = (head_cls_i == NK_VC_MVSX) ? {NK_VSTART_W{1'b0}} : head_vstart_i;
      new_mask_from = 1'b0;
      new_mask_to = 1'b0;
      new_end_write = head_end_write;
      new_group_first = head_group_first;
      new_group_end = head_group_end;
      new_src_words = {head_src2_regs, 1'b0};
      new_dst_lo = head_dst_lo;
      new_dst_hi = head_dst_hi;
      new_src1_lo = head_whole ? head_src2_lo : head_src1_lo;
      new_src1_hi = head_whole ? head_src2_hi : head_reduces ? head_src1_lo + 7'd1 : head_src1_hi;
      new_src2_lo = head_src2_lo;
      new_src2_hi = head_src2_hi;
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  wire [SLOTS-1:0] older_pair;
  wire [PORTS*WORDS-1:0] read_block;
  wire [PORTS*WORDS-1:0] write_block;
  wire [PORTS*SL_W-1:0] check_slot;
  wire [2*GROUPS_W-1:0] mem_avail;

  wire [PORTS-1:0] done;
  wire [PORTS*SL_W-1:0] done_slot;
  wire [PORTS-1:0] done_write_en;
  wire [PORTS*PTR_W-1:0] done_written;
  wire [PORTS*PTR_W-1:0] done_read1;
  wire [PORTS*PTR_W-1:0] done_read2;
  wire [PORTS-1:0] done_last;
  wire [PORTS-1:0] done_scalar;

  // Memory slots: register group, access kind and progress. nk_vlsu
  // generates the slot of the last handshake, so the scoreboard answers for
  // that slot, or for the new one in the cycle it is taken.
  wire lx_take = lx_valid_o && lx_ready_i;
  reg [4:0] mem_vreg_q[0:1];
  reg [1:0] mem_store_q;
  reg [1:0] mem_vm_q;
  reg [GROUPS_W-1:0] mem_words_q[0:1];
  reg [1:0] mem_exec_q;
  reg mem_pend_q;
  reg mem_gen_q;
  wire mem_query = lx_take ? mem_pend_q : mem_gen_q;
  reg [2*PTR_W-1:0] mem_prog;

  always @(*) begin : memory_progress
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      mem_prog[k*PTR_W+:PTR_W] = (valid_q[MEM_SLOT+k] && mem_exec_q[k]) ?
          {1'b0, mem_vreg_q[k], 1'b0} + {2'd0, lx_prog_i[k*GROUPS_W+:GROUPS_W]} : {PTR_W{1'b0}};
    end
  end

  nk_vseq_score u_score (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_q),
      .alloc_i        (alloc),
      .alloc_slot_i   (alloc_slot),
      .alloc_v0_i     (head_go && !head_vm_i),
      .alloc_hide_i   ((head_go && defer_q) ? (link_r_slot | v0_link_slot) : {SLOTS{1'b0}}),
      .alloc_dst_lo_i (new_dst_lo),
      .alloc_dst_hi_i (new_dst_hi),
      .alloc_src1_lo_i(new_src1_lo),
      .alloc_src1_hi_i(new_src1_hi),
      .alloc_src2_lo_i(new_src2_lo),
      .alloc_src2_hi_i(new_src2_hi),
      .done_i         (done),
      .done_slot_i    (done_slot),
      .done_write_en_i(done_write_en),
      .done_written_i (done_written),
      .done_read1_i   (done_read1),
      .done_read2_i   (done_read2),
      .done_last_i    (done_last),
      .mem_prog_i     (mem_prog),
      .mem_query_i    (mem_query),
      .mem_store_i    (mem_store_q),
      .mem_vm_i       (mem_vm_q),
      .mem_vreg_i     ({mem_vreg_q[1], mem_vreg_q[0]}),
      .mem_words_i    ({mem_words_q[1], mem_words_q[0]}),
      .port_slot_i    (check_slot),
      .older_pair_o   (older_pair),
      .read_block_o   (read_block),
      .write_block_o  (write_block),
      .mem_avail_o    (mem_avail)
  );

  // ==========================================================================
  // Deferred reshuffle link
  // ==========================================================================

  // The narrowing's micro-operation m reads source word 2 x first group + m
  // of its group, and its destination word g is read and written by the
  // micro-operation of group g, part 1.
  reg link_i_pick_q;
  reg link_i_mac_q;
  reg link_i_on_q;
  reg [PTR_W-1:0] link_base_q;
  reg [PTR_W-1:0] link_end_q;
  reg link_reads_q;
  reg [GROUPS_W:0] link_first_q;
  reg [1:0] link_shift_q;
  reg link_tail_q;
  reg link_scratch_q;
  reg [PTR_W-1:0] link_scratch_word_q;
  reg [GROUPS_W+1:0] link_i_done_q;
  reg [GROUPS_W-1:0] link_r_done_q;

  wire [1:0] link_i_unit = link_i_mac_q ? NK_VU_MAC : NK_VU_ALU;
  wire [SL_W-1:0] link_i_id = {link_i_unit, link_i_pick_q};
  wire link_i_step = link_i_alive_q && done[link_i_unit] &&
      (done_slot[link_i_unit*SL_W+:SL_W] == link_i_id);
  wire link_r_step = link_q && done[NK_VU_XL] && (done_slot[NK_VU_XL*SL_W+:SL_W] == link_r_id);
  wire [GROUPS_W+1:0] link_i_reach = ({1'b0, link_first_q} + link_i_done_q) >> link_shift_q;
  wire [PTR_W:0] link_i_limit = {1'b0, link_base_q} + {{(PTR_W - GROUPS_W - 1) {1'b0}}, link_i_reach};

  // A masked reduction into v0, or a vwredsum with vd in its vs2 group,
  // converts vd once every accumulation step is done, and its final step
  // waits for that. The hold starts only once the reduction owns slot
  // link_i_pick_q, because the reshuffle is allocated first and until then
  // the slot may hold an older reduction that the new one waits behind.
  wire link_red_done;
  wire link_tail_hold = link_i_alive_q && ((link_q && link_tail_q) || v0_link_q);

  // The v0 reshuffle behind a linked vwredsum converts nothing until every
  // accumulation step is done, or the reduction has left.
  wire v0_hold = v0_link_q && !(link_i_on_q && (!link_i_alive_q || link_red_done));

  reg [PORTS-1:0] gate_en;
  reg [PORTS-1:0] gate_pick;
  reg [PORTS*(PTR_W+1)-1:0] gate_lo;

  always @(*) begin
    gate_en = {PORTS{1'b0}};
    gate_pick = {PORTS{1'b0}};
    gate_lo = {(PORTS * (PTR_W + 1)) {1'b0}};
    gate_en[NK_VU_ALU] = link_q && link_i_alive_q && !link_i_mac_q;
    gate_en[NK_VU_MAC] = link_q && link_i_alive_q && link_i_mac_q;
    gate_pick[NK_VU_ALU] = link_i_pick_q;
    gate_pick[NK_VU_MAC] = link_i_pick_q;
    gate_lo[NK_VU_ALU*(PTR_W+1)+:PTR_W+1] = {1'b0, link_base_q}
                                           + {{(PTR_W - GROUPS_W + 1) {1'b0}}, link_r_done_q};
    gate_lo[NK_VU_MAC*(PTR_W+1)+:PTR_W+1] = gate_lo[NK_VU_ALU*(PTR_W+1)+:PTR_W+1];
    // A reduction reads no source after its accumulation steps, so a vs1
    // link releases its last words there. Waiting for the reduction to leave
    // would deadlock against a v0 reshuffle, which its final step waits for.
    gate_en[NK_VU_XL] = link_q && (!link_i_on_q || link_i_alive_q);
    gate_pick[NK_VU_XL] = link_r_pick_q;
    gate_lo[NK_VU_XL*(PTR_W+1)+:PTR_W+1] = !link_i_on_q ? {1'b0, link_base_q} :
        (link_tail_q || link_reads_q) && link_red_done ? {1'b0, link_end_q} :
        !link_tail_q ? link_i_limit : {1'b0, link_base_q};
  end

  always @(posedge clk_i or negedge rst_ni) begin : link_state
    if (!rst_ni) begin
      defer_q             <= 1'b0;
      link_q              <= 1'b0;
      link_r_pick_q       <= 1'b0;
      link_i_pick_q       <= 1'b0;
      link_i_on_q         <= 1'b0;
      link_i_alive_q      <= 1'b0;
      link_base_q         <= {PTR_W{1'b0}};
      link_end_q          <= {PTR_W{1'b0}};
      link_reads_q        <= 1'b0;
      link_first_q        <= {(GROUPS_W + 1) {1'b0}};
      link_shift_q        <= 2'd0;
      link_tail_q         <= 1'b0;
      link_scratch_q      <= 1'b0;
      link_scratch_word_q <= {PTR_W{1'b0}};
      link_i_mac_q        <= 1'b0;
      link_i_done_q       <= {(GROUPS_W + 2) {1'b0}};
      link_r_done_q       <= {GROUPS_W{1'b0}};
      stage_q             <= 1'b0;
      v0_link_q           <= 1'b0;
      v0_link_pick_q      <= 1'b0;
    end else begin
      if (conv_go && conv_scratch) begin
        stage_q <= 1'b1;
      end
      if (head_go) begin
        stage_q <= 1'b0;
      end
      if (link_i_step) begin
        link_i_done_q <= link_i_done_q + 1'b1;
      end
      if (link_r_step) begin
        link_r_done_q <= link_r_done_q + 1'b1;
      end
      if (link_i_alive_q && !valid_q[link_i_id]) begin
        link_i_alive_q <= 1'b0;
      end
      if (link_q && !valid_q[link_r_id] && !defer_q) begin
        link_q <= 1'b0;
      end
      if (v0_link_q && !valid_q[v0_link_id]) begin
        v0_link_q <= 1'b0;
      end
      if (v0_go) begin
        v0_link_q      <= 1'b1;
        v0_link_pick_q <= alloc_pick;
      end
      if (defer_go) begin
        defer_q             <= 1'b1;
        link_q              <= 1'b1;
        link_r_pick_q       <= alloc_pick;
        link_i_on_q         <= 1'b0;
        link_base_q         <= new_dst_lo;
        link_end_q          <= new_dst_hi;
        link_reads_q        <= defer_reads;
        link_i_done_q       <= {(GROUPS_W + 2) {1'b0}};
        link_r_done_q       <= {GROUPS_W{1'b0}};
        link_tail_q         <= defer_tail;
        link_scratch_q      <= defer_scratch;
        link_scratch_word_q <= defer_scratch_last ? new_dst_hi - 1'b1 : new_dst_lo;
      end
      if (head_go && defer_q) begin
        defer_q        <= 1'b0;
        link_i_on_q    <= 1'b1;
        link_i_alive_q <= 1'b1;
        link_i_pick_q  <= alloc_pick;
        link_i_mac_q   <= head_unit_i == NK_VU_MAC;
        link_first_q   <= defer_first;
        link_shift_q   <= defer_shift;
      end
    end
  end

  // ==========================================================================
  // Issue ports
  // ==========================================================================

  wire [PORTS-1:0] port_load;
  wire [PORTS-1:0] port_load_pick;
  wire [PORTS-1:0] port_load_last;
  wire [PORTS-1:0] port_load_tail;
  wire [PORTS-1:0] port_free;
  wire [PORTS-1:0] port_scalar_go;
  wire [2*TAIL_INFO_W-1:0] tail_info;
  wire [2*TAIL_INFO_W-1:0] unused_tail_info_mac;
  wire [2*TAIL_INFO_W-1:0] xl_tail_info;

  reg tail_go;
  reg [SL_W-1:0] tail_slot;
  reg [NK_XL_UOP_W-1:0] tail_uop;
  reg sr_busy_q;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam UOP_W = (port == 2) ? NK_XL_UOP_W : NK_LN_UOP_W;

      wire port_ready;
      wire port_valid;
      wire [UOP_W-1:0] port_uop;
      wire port_done;
      wire [2*TAIL_INFO_W-1:0] port_tail_info;
      wire [UOP_W-1:0] port_tail_uop;

      if (port == 0) begin : g_alu
        assign port_ready  = alu_ready_i;
        assign port_done   = alu_done_i;
        assign alu_valid_o = port_valid;
        assign alu_uop_o   = port_uop;
        assign tail_info   = port_tail_info;
      end else if (port == 1) begin : g_mac
        assign port_ready           = mac_ready_i;
        assign port_done            = mac_done_i;
        assign mac_valid_o          = port_valid;
        assign mac_uop_o            = port_uop;
        assign unused_tail_info_mac = port_tail_info;
      end else begin : g_xl
        assign port_ready   = xl_ready_i;
        assign port_done    = xl_done_i;
        assign xl_valid_o   = port_valid;
        assign xl_uop_o     = port_uop;
        assign xl_tail_info = port_tail_info;
      end
      assign port_tail_uop = tail_uop[UOP_W-1:0];

      nk_vseq_port #(
          .PORT (port),
          .UOP_W(UOP_W)
      ) u_port (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .alloc_i(alloc && (alloc_unit == port)),
          .alloc_pick_i(alloc_pick),
          .alloc_cls_i(new_cls),
          .alloc_op_i(new_op),
          .alloc_sew_i(new_sew),
          .alloc_sew_to_i(new_sew_to),
          .alloc_vd_i(new_vd),
          .alloc_vs1_i(new_vs1),
          .alloc_vs2_i(new_vs2),
          .alloc_vs1_vec_i(new_vs1_vec),
          .alloc_ascalar_i(new_ascalar),
          .alloc_vm_i(new_vm),
          .alloc_scalar_i(new_scalar),
          .alloc_ext_i(head_ext_i),
          .alloc_vl_i(new_vl),
          .alloc_vstart_i(new_vstart),
          .alloc_vxrm_i(head_vxrm_i),
          .alloc_mask_from_i(new_mask_from),
          .alloc_mask_to_i(new_mask_to),
          .alloc_end_write_i(new_end_write),
          .alloc_group_first_i(new_group_first),
          .alloc_group_end_i(new_group_end),
          .alloc_src_words_i(new_src_words),
          .alloc_slide_groups_i(head_slide_groups),
          .alloc_slide_rest_i(head_slide_rest),
          .alloc_slide_elems_i(head_slide_elems),
          .alloc_slide_vstart_i(head_slide_vstart),
          .alloc_last_group_i(head_last_group),
          .alloc_last_pos_i(head_last_pos),
          .alloc_dst_lo_i(new_dst_lo),
          .alloc_dst_hi_i(new_dst_hi),
          .alloc_src1_hi_i(new_src1_hi),
          .alloc_src2_lo_i(new_src2_lo),
          .alloc_src2_hi_i(new_src2_hi),
          .valid_i(valid_q[2*port+:2]),
          .issued_i(issued_q[2*port+:2]),
          .tail_i(tail_q[2*port+:2]),
          .older_i(older_pair[2*port]),
          .check_slot_o(check_slot[port*SL_W+:SL_W]),
          .read_block_i(read_block[port*WORDS+:WORDS]),
          .write_block_i(write_block[port*WORDS+:WORDS]),
          .scalar_hold_i(sr_valid_o || sr_busy_q),
          .gate_en_i(gate_en[port]),
          .gate_pick_i(gate_pick[port]),
          .gate_reads_i((port == NK_VU_ALU) && link_reads_q),
          .gate_lo_i(gate_lo[port*(PTR_W+1)+:PTR_W+1]),
          .gate_hi_i({1'b0, link_end_q}),
          .hold_en_i((port == NK_VU_XL) && v0_hold),
          .hold_pick_i(v0_link_pick_q),
          .alloc_scratch_i     (((port == NK_VU_XL) && conv_go && conv_scratch) ||
                                ((port != NK_VU_XL) && head_go && stage_q)),
          .scratch_en_i        ((port == NK_VU_XL) ? (link_q && link_scratch_q) :
                                (link_i_alive_q && link_scratch_q && (link_i_unit == port))),
          .scratch_pick_i((port == NK_VU_XL) ? link_r_pick_q : link_i_pick_q),
          .scratch_word_i(link_scratch_word_q),
          .tail_go_i((port == 2) && tail_go),
          .tail_slot_i(tail_slot),
          .tail_uop_i(port_tail_uop),
          .uop_valid_o(port_valid),
          .uop_ready_i(port_ready),
          .uop_o(port_uop),
          .free_o(port_free[port]),
          .load_o(port_load[port]),
          .load_pick_o(port_load_pick[port]),
          .load_last_o(port_load_last[port]),
          .load_tail_o(port_load_tail[port]),
          .scalar_go_o(port_scalar_go[port]),
          .done_i(port_done),
          .done_slot_o(done_slot[port*SL_W+:SL_W]),
          .done_write_en_o(done_write_en[port]),
          .done_written_o(done_written[port*PTR_W+:PTR_W]),
          .done_read1_o(done_read1[port*PTR_W+:PTR_W]),
          .done_read2_o(done_read2[port*PTR_W+:PTR_W]),
          .done_last_o(done_last[port]),
          .done_scalar_o(done_scalar[port]),
          .tail_info_o(port_tail_info)
      );

      assign done[port] = port_done;
    end
  endgenerate

  // ==========================================================================
  // Final step of reductions
  // ==========================================================================

  // A reduction slot whose accumulation steps are all done sends its final
  // step on the cross-lane port, ahead of that port's own candidate. Its
  // verdict is kept a cycle ahead like the candidates'.
  reg [LANE_SLOTS-1:0] load_event;
  reg [LANE_SLOTS-1:0] done_event;
  reg [OUT_W-1:0] out_q[0:LANE_SLOTS-1];

  wire [SL_W-1:0] link_i_alu_id = {NK_VU_ALU, link_i_pick_q};

  assign link_red_done = tail_q[link_i_alu_id] && (out_q[link_i_alu_id] == {OUT_W{1'b0}});
  reg [OUT_W-1:0] out_next[0:LANE_SLOTS-1];
  reg [1:0] tail_ready_q;
  reg [1:0] tail_ready_d;
  reg [TAIL_INFO_W-1:0] tail_fields;
  reg tail_next;

  always @(*) begin : slot_events
    integer s;
    integer p;

    load_event = {LANE_SLOTS{1'b0}};
    done_event = {LANE_SLOTS{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      if (port_load[p]) begin
        load_event[2*p+port_load_pick[p]] = 1'b1;
      end
      if (done[p]) begin
        done_event[done_slot[p*SL_W+:SL_W]] = 1'b1;
      end
    end
    if (tail_go) begin
      load_event[tail_slot] = 1'b1;
    end
    for (s = 0; s < LANE_SLOTS; s = s + 1) begin
      out_next[s] = out_q[s] + {{(OUT_W - 1) {1'b0}}, load_event[s]}
                  - {{(OUT_W - 1) {1'b0}}, done_event[s]};
    end
  end

  always @(*) begin : tail_issue
    integer s;

    tail_go   = (tail_ready_q != 2'b00) && port_free[2];
    tail_slot = {{(SL_W - 1) {1'b0}}, !tail_ready_q[0]};

    for (s = 0; s < 2; s = s + 1) begin
      tail_next       = (tail_q[s] || (port_load_tail[0] && (port_load_pick[0] == s[0])))
                     && !(tail_go && (tail_slot == s[SL_W-1:0]));
      tail_ready_d[s] = tail_next && (out_next[s] == {OUT_W{1'b0}}) &&
          !(link_tail_hold && (link_i_pick_q == s[0]));
    end

    tail_fields = tail_info[tail_slot[0]*TAIL_INFO_W+:TAIL_INFO_W];
    tail_uop = {NK_XL_UOP_W{1'b0}};
    tail_uop[NK_XL_U_OP+:NK_XL_OP_W] = tail_fields[18] ? NK_XL_REDSUM
                                                      : NK_XL_REDSUM + {2'd0, tail_fields[17:15]};
    tail_uop[NK_XL_U_SEW+:NK_SEW_W] = tail_fields[20:19];
    tail_uop[NK_XL_U_TAG+:NK_LN_TAG_W] = tail_slot[NK_LN_TAG_W-1:0];
    tail_uop[NK_XL_U_VD+:NK_VRF_ADDR_W] = {tail_fields[4:0], 1'b0};
    tail_uop[NK_XL_U_VS1+:NK_VRF_ADDR_W] = {tail_fields[9:5], 1'b0};
    tail_uop[NK_XL_U_VS2+:NK_VRF_ADDR_W] = {tail_fields[14:10], 1'b0};
    tail_uop[NK_XL_U_VM] = 1'b1;
    tail_uop[NK_XL_U_VL+:NK_VL_W] = tail_fields[21+:NK_VL_W];
  end

  // ==========================================================================
  // Load/store slots
  // ==========================================================================

  // Memory slot k of nk_vseq is execution slot k of nk_vlsu, which reports
  // progress and completion per slot.
  assign lx_slot_o = mem_pend_q;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  assign idle_o = (valid_q == {SLOTS{1'b0}}) && !head_valid_i;

  always @(posedge clk_i or negedge rst_ni) begin : slot_state
    integer s;
    integer k;

    if (!rst_ni) begin
      valid_q        <= {SLOTS{1'b0}};
      scratch_user_q <= {SLOTS{1'b0}};
      issued_q       <= {SLOTS{1'b0}};
      tail_q         <= {SLOTS{1'b0}};
      tail_ready_q   <= 2'b00;
      for (s = 0; s < LANE_SLOTS; s = s + 1) begin
        out_q[s] <= {OUT_W{1'b0}};
      end
      for (k = 0; k < 2; k = k + 1) begin
        mem_vreg_q[k]  <= 5'd0;
        mem_words_q[k] <= {GROUPS_W{1'b0}};
      end
      mem_store_q <= 2'b00;
      mem_vm_q    <= 2'b11;
      mem_exec_q  <= 2'b00;
      mem_pend_q  <= 1'b0;
      mem_gen_q   <= 1'b0;
      lx_valid_o  <= 1'b0;
      lx_vreg_o   <= 5'd0;
      lx_vm_o     <= 1'b1;
      lx_layout_o <= {(8 * 3) {1'b0}};
      lx_avail_o  <= {(2 * GROUPS_W) {1'b0}};
      sr_valid_o  <= 1'b0;
      sr_busy_q   <= 1'b0;
      sr_rd_o     <= 5'd0;
      sr_data_o   <= 64'd0;
    end else begin

      // ---------------------------------------------------------------- issue progress
      for (s = 0; s < LANE_SLOTS; s = s + 1) begin
        out_q[s] <= out_next[s];
        if (valid_q[s] && issued_q[s] && (out_next[s] == {OUT_W{1'b0}})) begin
          valid_q[s] <= 1'b0;
        end
      end
      for (k = 0; k < PORTS; k = k + 1) begin
        if (port_load[k] && port_load_last[k]) begin
          if (port_load_tail[k]) begin
            tail_q[2*k+port_load_pick[k]] <= 1'b1;
          end else begin
            issued_q[2*k+port_load_pick[k]] <= 1'b1;
          end
        end
      end
      tail_ready_q <= tail_ready_d;
      if (tail_go) begin
        tail_q[tail_slot]   <= 1'b0;
        issued_q[tail_slot] <= 1'b1;
      end

      // ---------------------------------------------------------------- allocation
      if (alloc) begin
        valid_q[alloc_slot] <= 1'b1;
        scratch_user_q[alloc_slot] <= (conv_go && conv_scratch) || (defer_go && defer_scratch) ||
            (head_go && (stage_q || (defer_q && link_scratch_q)));
        issued_q[alloc_slot] <= (head_go && (head_unit_i == NK_VU_LSU)) || (new_group_end <= new_group_first);
        tail_q[alloc_slot] <= 1'b0;
      end

      // ---------------------------------------------------------------- memory issue
      if (head_go && (head_unit_i == NK_VU_LSU)) begin
        lx_valid_o <= 1'b1;
        lx_vreg_o <= head_vd_i;
        lx_vm_o <= head_vm_i;
        lx_layout_o <= head_mem_layouts;
        mem_pend_q <= alloc_pick;
        mem_vreg_q[alloc_pick] <= head_vd_i;
        mem_store_q[alloc_pick] <= head_store_i;
        mem_vm_q[alloc_pick] <= head_vm_i;
        mem_words_q[alloc_pick] <= head_store_i ? head_src2_hi[GROUPS_W-1:0] - head_src2_lo[GROUPS_W-1:0]
                                              : head_dst_hi[GROUPS_W-1:0] - head_dst_lo[GROUPS_W-1:0];
      end
      if (lx_take) begin
        lx_valid_o <= 1'b0;
        mem_gen_q  <= mem_pend_q;
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (lx_take && (mem_pend_q == k[0])) begin
          mem_exec_q[k] <= 1'b1;
        end else if (lx_done_i[k]) begin
          mem_exec_q[k] <= 1'b0;
        end
        if (lx_done_i[k]) begin
          valid_q[MEM_SLOT+k] <= 1'b0;
        end
      end
      lx_avail_o <= mem_avail;

      // ---------------------------------------------------------------- scalar results
      // The destination register comes from the field of the cross-lane
      // slot, which stays valid until this done.
      if (port_scalar_go[2]) begin
        sr_busy_q <= 1'b1;
      end
      if (done[2] && done_scalar[2]) begin
        sr_valid_o <= 1'b1;
        sr_rd_o    <= xl_tail_info[done_slot[2*SL_W]*TAIL_INFO_W+:5];
        sr_data_o  <= xl_done_data_i;
        sr_busy_q  <= 1'b0;
      end
      if (sr_valid_o && sr_ready_i) begin
        sr_valid_o <= 1'b0;
      end
    end
  end

  wire unused_signals = ^{
    older_pair[7:6],
    older_pair[5],
    older_pair[3],
    older_pair[1],
    port_free[1:0],
    unused_tail_info_mac,
    xl_tail_info,
    port_load_last[2],
    port_load_tail[2:1],
    port_scalar_go[1:0],
    done_scalar[1:0],
    head_emul_i,
    head_mode_i
  };

endmodule

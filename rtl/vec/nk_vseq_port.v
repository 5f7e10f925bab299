// ============================================================================
// nk_vseq_port.v : issue port of one functional unit and its two slots
// ============================================================================

module nk_vseq_port #(
    parameter PORT  = 0,
    parameter UOP_W = 128
) (
    clk_i,
    rst_ni,
    alloc_i,
    alloc_pick_i,
    alloc_cls_i,
    alloc_op_i,
    alloc_sew_i,
    alloc_sew_to_i,
    alloc_vd_i,
    alloc_vs1_i,
    alloc_vs2_i,
    alloc_vs1_vec_i,
    alloc_ascalar_i,
    alloc_vm_i,
    alloc_scalar_i,
    alloc_ext_i,
    alloc_vl_i,
    alloc_vstart_i,
    alloc_vxrm_i,
    alloc_mask_from_i,
    alloc_mask_to_i,
    alloc_end_write_i,
    alloc_group_first_i,
    alloc_group_end_i,
    alloc_src_words_i,
    alloc_slide_groups_i,
    alloc_slide_rest_i,
    alloc_slide_elems_i,
    alloc_slide_vstart_i,
    alloc_last_group_i,
    alloc_last_pos_i,
    alloc_dst_lo_i,
    alloc_dst_hi_i,
    alloc_src1_hi_i,
    alloc_src2_lo_i,
    alloc_src2_hi_i,
    valid_i,
    issued_i,
    tail_i,
    older_i,
    check_slot_o,
    read_block_i,
    write_block_i,
    scalar_hold_i,
    gate_en_i,
    gate_pick_i,
    gate_reads_i,
    gate_lo_i,
    gate_hi_i,
    hold_en_i,
    hold_pick_i,
    alloc_scratch_i,
    scratch_en_i,
    scratch_pick_i,
    scratch_word_i,
    tail_go_i,
    tail_slot_i,
    tail_uop_i,
    uop_valid_o,
    uop_ready_i,
    uop_o,
    free_o,
    load_o,
    load_pick_o,
    load_last_o,
    load_tail_o,
    scalar_go_o,
    done_i,
    done_slot_o,
    done_write_en_o,
    done_written_o,
    done_read1_o,
    done_read2_o,
    done_last_o,
    done_scalar_o,
    tail_info_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam SL_W = NK_VS_SLOT_W;
  localparam WORDS = NK_VS_WORDS;
  localparam PTR_W = NK_VS_PTR_W;
  localparam GROUPS_W = NK_VS_GROUPS_W;
  localparam DONE_DEPTH = 8;
  localparam DONE_PTR_W = 3;
  localparam DONE_ENTRY_W = SL_W + 3 * PTR_W + 3;
  localparam TAIL_INFO_W = 5 + 5 + 5 + 3 + 1 + 2 + NK_VL_W;
  localparam [1:0] UNIT = PORT;

  input wire clk_i;
  input wire rst_ni;
  input wire alloc_i;
  input wire alloc_pick_i;
  input wire [3:0] alloc_cls_i;
  input wire [6:0] alloc_op_i;
  input wire [1:0] alloc_sew_i;
  input wire [1:0] alloc_sew_to_i;
  input wire [4:0] alloc_vd_i;
  input wire [4:0] alloc_vs1_i;
  input wire [4:0] alloc_vs2_i;
  input wire alloc_vs1_vec_i;
  input wire alloc_ascalar_i;
  input wire alloc_vm_i;
  input wire [63:0] alloc_scalar_i;
  input wire [1:0] alloc_ext_i;
  input wire [NK_VL_W-1:0] alloc_vl_i;
  input wire [NK_VSTART_W-1:0] alloc_vstart_i;
  input wire [1:0] alloc_vxrm_i;
  input wire alloc_mask_from_i;
  input wire alloc_mask_to_i;
  input wire alloc_end_write_i;
  input wire [GROUPS_W-1:0] alloc_group_first_i;
  input wire [GROUPS_W-1:0] alloc_group_end_i;
  input wire [GROUPS_W-1:0] alloc_src_words_i;
  input wire [GROUPS_W-1:0] alloc_slide_groups_i;
  input wire [GROUPS_W-1:0] alloc_slide_rest_i;
  input wire [GROUPS_W-1:0] alloc_slide_elems_i;
  input wire [NK_VSTART_W-1:0] alloc_slide_vstart_i;
  input wire [GROUPS_W-1:0] alloc_last_group_i;
  input wire [NK_XL_SHIFT_W-1:0] alloc_last_pos_i;
  input wire [PTR_W-1:0] alloc_dst_lo_i;
  input wire [PTR_W-1:0] alloc_dst_hi_i;
  input wire [PTR_W-1:0] alloc_src1_hi_i;
  input wire [PTR_W-1:0] alloc_src2_lo_i;
  input wire [PTR_W-1:0] alloc_src2_hi_i;
  input wire [1:0] valid_i;
  input wire [1:0] issued_i;
  input wire [1:0] tail_i;
  input wire older_i;
  output wire [SL_W-1:0] check_slot_o;
  input wire [WORDS-1:0] read_block_i;
  input wire [WORDS-1:0] write_block_i;
  input wire scalar_hold_i;
  input wire gate_en_i;
  input wire gate_pick_i;
  input wire gate_reads_i;
  input wire [PTR_W:0] gate_lo_i;
  input wire [PTR_W:0] gate_hi_i;
  input wire hold_en_i;
  input wire hold_pick_i;
  input wire alloc_scratch_i;
  input wire scratch_en_i;
  input wire scratch_pick_i;
  input wire [PTR_W-1:0] scratch_word_i;
  input wire tail_go_i;
  input wire [SL_W-1:0] tail_slot_i;
  input wire [UOP_W-1:0] tail_uop_i;
  output reg uop_valid_o;
  input wire uop_ready_i;
  output wire [UOP_W-1:0] uop_o;
  output wire free_o;
  output wire load_o;
  output wire load_pick_o;
  output wire load_last_o;
  output wire load_tail_o;
  output wire scalar_go_o;
  input wire done_i;
  output wire [SL_W-1:0] done_slot_o;
  output wire done_write_en_o;
  output wire [PTR_W-1:0] done_written_o;
  output wire [PTR_W-1:0] done_read1_o;
  output wire [PTR_W-1:0] done_read2_o;
  output wire done_last_o;
  output wire done_scalar_o;
  output wire [2*TAIL_INFO_W-1:0] tail_info_o;

  // word of a blocked set; words past the register file are never blocked
  function automatic blocked;
    input [WORDS-1:0] words;
    input [PTR_W-1:0] word;
    begin
      blocked = !word[PTR_W-1] && words[word[PTR_W-2:0]];
    end
  endfunction

  // both words of the even pair that holds a word
  function automatic [1:0] pair_blocked;
    input [WORDS-1:0] words;
    input [PTR_W-1:0] word;
    begin
      pair_blocked = word[PTR_W-1] ? 2'b00 : words[{word[PTR_W-2:1], 1'b0}+:2];
    end
  endfunction

  // ==========================================================================
  // Slot payload
  // ==========================================================================

  // The destination range always starts at word {vd, 0}, and on the
  // cross-lane port, the only one that reads it, the vs2 range at word
  // {vs2, 0}, so these two ends are formed from the register fields.
  reg [3:0] cls_q[0:1];
  reg [6:0] op_q[0:1];
  reg [1:0] sew_q[0:1];
  reg [1:0] sew_to_q[0:1];
  reg [4:0] vd_q[0:1];
  reg [4:0] vs1_q[0:1];
  reg [4:0] vs2_q[0:1];
  reg [63:0] scalar_q[0:1];
  reg [1:0] ext_q[0:1];
  reg [NK_VL_W-1:0] vl_q[0:1];
  reg [NK_VSTART_W-1:0] vstart_q[0:1];
  reg [1:0] vxrm_q[0:1];
  reg [GROUPS_W-1:0] group_end_q[0:1];
  reg [GROUPS_W-1:0] src_words_q[0:1];
  reg [GROUPS_W-1:0] slide_groups_q[0:1];
  reg [GROUPS_W-1:0] slide_rest_q[0:1];
  reg [GROUPS_W-1:0] slide_elems_q[0:1];
  reg [NK_VSTART_W-1:0] slide_vstart_q[0:1];
  reg [GROUPS_W-1:0] last_group_q[0:1];
  reg [NK_XL_SHIFT_W-1:0] last_pos_q[0:1];
  reg [PTR_W-1:0] dst_hi_q[0:1];
  reg [PTR_W-1:0] src1_hi_q[0:1];
  reg [PTR_W-1:0] src2_hi_q[0:1];
  reg [1:0] vs1_vec_q;
  reg [1:0] ascalar_q;
  reg [1:0] vm_q;
  reg [1:0] mask_from_q;
  reg [1:0] mask_to_q;
  reg [1:0] end_write_q;
  reg [1:0] scratch_q;

  always @(posedge clk_i) begin
    if (alloc_i) begin
      cls_q[alloc_pick_i]          <= alloc_cls_i;
      op_q[alloc_pick_i]           <= alloc_op_i;
      sew_q[alloc_pick_i]          <= alloc_sew_i;
      sew_to_q[alloc_pick_i]       <= alloc_sew_to_i;
      vd_q[alloc_pick_i]           <= alloc_vd_i;
      vs1_q[alloc_pick_i]          <= alloc_vs1_i;
      vs2_q[alloc_pick_i]          <= alloc_vs2_i;
      scalar_q[alloc_pick_i]       <= alloc_scalar_i;
      ext_q[alloc_pick_i]          <= alloc_ext_i;
      vl_q[alloc_pick_i]           <= alloc_vl_i;
      vstart_q[alloc_pick_i]       <= alloc_vstart_i;
      vxrm_q[alloc_pick_i]         <= alloc_vxrm_i;
      group_end_q[alloc_pick_i]    <= alloc_group_end_i;
      src_words_q[alloc_pick_i]    <= alloc_src_words_i;
      slide_groups_q[alloc_pick_i] <= alloc_slide_groups_i;
      slide_rest_q[alloc_pick_i]   <= alloc_slide_rest_i;
      slide_elems_q[alloc_pick_i]  <= alloc_slide_elems_i;
      slide_vstart_q[alloc_pick_i] <= alloc_slide_vstart_i;
      last_group_q[alloc_pick_i]   <= alloc_last_group_i;
      last_pos_q[alloc_pick_i]     <= alloc_last_pos_i;
      dst_hi_q[alloc_pick_i]       <= alloc_dst_hi_i;
      src1_hi_q[alloc_pick_i]      <= alloc_src1_hi_i;
      src2_hi_q[alloc_pick_i]      <= alloc_src2_hi_i;
    end
  end

  // ==========================================================================
  // Next micro-operation of the feeding slot
  // ==========================================================================

  // The older of the two slots that still have groups to hand out feeds the
  // candidate register.
  reg [GROUPS_W-1:0] group_q[0:1];
  reg [1:0] part_q;
  reg [1:0] started_q;

  wire [1:0] feeding = valid_i & ~issued_i & ~tail_i;
  wire feed_valid = |feeding;
  wire feed = !feeding[0] || (feeding[1] && older_i);

  wire [PTR_W-1:0] next_dst;
  wire [PTR_W-1:0] next_src1;
  wire [PTR_W-1:0] next_src2;
  wire next_dst_pair;
  wire next_reads1;
  wire next_reads2;
  wire next_reads2_pair;
  wire next_writes;
  wire next_guard;
  wire [PTR_W-1:0] next_guard_word;
  wire next_first;
  wire next_fresh;
  wire next_lane_last;
  wire next_src1_valid;
  wire next_src2_valid;
  wire next_insert;
  wire [NK_LN_PART_W-1:0] next_part;
  wire [NK_XL_SHIFT_W-1:0] next_shift;
  wire [NK_XL_SHIFT_W-1:0] next_insert_pos;
  wire [NK_VSTART_W-1:0] next_vstart;
  wire [NK_LN_MIDX_W-1:0] next_mask_index;
  wire next_last;
  wire next_step;
  wire [PTR_W-1:0] next_written;
  wire [PTR_W-1:0] next_read1;
  wire [PTR_W-1:0] next_read2;

  nk_vseq_step #(
      .UNIT(UNIT)
  ) u_step (
      .cls_i         (cls_q[feed]),
      .op_i          (op_q[feed]),
      .sew_i         (sew_q[feed]),
      .vd_i          (vd_q[feed]),
      .vs1_i         (vs1_q[feed]),
      .vs2_i         (vs2_q[feed]),
      .vs1_vec_i     (vs1_vec_q[feed]),
      .ext_i         (ext_q[feed]),
      .vstart_i      (vstart_q[feed]),
      .group_end_i   (group_end_q[feed]),
      .src_words_i   (src_words_q[feed]),
      .slide_groups_i(slide_groups_q[feed]),
      .slide_rest_i  (slide_rest_q[feed]),
      .slide_elems_i (slide_elems_q[feed]),
      .slide_vstart_i(slide_vstart_q[feed]),
      .last_group_i  (last_group_q[feed]),
      .last_pos_i    (last_pos_q[feed]),
      .dst_lo_i      ({1'b0, vd_q[feed], 1'b0}),
      .dst_hi_i      (dst_hi_q[feed]),
      .src1_hi_i     (src1_hi_q[feed]),
      .src2_lo_i     ({1'b0, vs2_q[feed], 1'b0}),
      .src2_hi_i     (src2_hi_q[feed]),
      .group_i       (group_q[feed]),
      .part_i        (part_q[feed]),
      .started_i     (started_q[feed]),
      .dst_o         (next_dst),
      .src1_o        (next_src1),
      .src2_o        (next_src2),
      .dst_pair_o    (next_dst_pair),
      .reads1_o      (next_reads1),
      .reads2_o      (next_reads2),
      .reads2_pair_o (next_reads2_pair),
      .writes_o      (next_writes),
      .guard_o       (next_guard),
      .guard_word_o  (next_guard_word),
      .first_o       (next_first),
      .fresh_o       (next_fresh),
      .lane_last_o   (next_lane_last),
      .src1_valid_o  (next_src1_valid),
      .src2_valid_o  (next_src2_valid),
      .insert_o      (next_insert),
      .part_o        (next_part),
      .shift_o       (next_shift),
      .insert_pos_o  (next_insert_pos),
      .vstart_o      (next_vstart),
      .mask_index_o  (next_mask_index),
      .last_o        (next_last),
      .step_o        (next_step),
      .written_o     (next_written),
      .read1_o       (next_read1),
      .read2_o       (next_read2)
  );

  // ---------------------------------------------------------------- scratch words
  // On the cross-lane port a reshuffle writes the scratch words instead of
  // its register: every word of a slot that stages v0, or the one word of
  // a linked reshuffle that its instruction reads and writes in one
  // micro-operation. On the ALU and MAC ports the slot bit sends reads of
  // v0 as data to the scratch words, and the match takes the old
  // destination word from its scratch word.
  wire next_scratch_word = scratch_en_i && (feed == scratch_pick_i) && next_writes &&
      ((next_dst == scratch_word_i) || (next_dst_pair && ({next_dst[PTR_W-1:1], 1'b1} == scratch_word_i)));
  wire next_scratch = (UNIT == NK_VU_XL) ? (scratch_q[feed] || next_scratch_word) : next_scratch_word;

  // ==========================================================================
  // Candidate register
  // ==========================================================================

  // The candidate holds the next micro-operation together with its hazard
  // verdict, which was computed in the cycle it was loaded or last checked.
  // Blocked sets only shrink for a given slot, so a verdict a cycle old can
  // only be late, never wrong.
  reg issue_valid_q;
  reg issue_ready_q;
  reg issue_pick_q;
  reg [PTR_W-1:0] issue_dst_q;
  reg [PTR_W-1:0] issue_src1_q;
  reg [PTR_W-1:0] issue_src2_q;
  reg issue_dst_pair_q;
  reg issue_reads1_q;
  reg issue_reads2_q;
  reg issue_reads2_pair_q;
  reg issue_writes_q;
  reg issue_guard_q;
  reg [PTR_W-1:0] issue_guard_word_q;
  reg issue_first_q;
  reg issue_fresh_q;
  reg issue_lane_last_q;
  reg issue_src1_valid_q;
  reg issue_src2_valid_q;
  reg issue_insert_q;
  reg [NK_LN_PART_W-1:0] issue_part_q;
  reg [NK_XL_SHIFT_W-1:0] issue_shift_q;
  reg [NK_XL_SHIFT_W-1:0] issue_insert_pos_q;
  reg [NK_VSTART_W-1:0] issue_vstart_q;
  reg [NK_LN_MIDX_W-1:0] issue_mask_index_q;
  reg issue_last_q;
  reg [PTR_W-1:0] issue_written_q;
  reg [PTR_W-1:0] issue_read1_q;
  reg [PTR_W-1:0] issue_read2_q;
  reg issue_scratch_q;

  // ---------------------------------------------------------------- hazard verdicts
  // The scoreboard returns the blocked words of one slot a cycle: the
  // feeding slot when a new micro-operation is loaded, else the slot of the
  // one held.
  wire [WORDS-1:0] read_blocked = read_block_i;
  wire [WORDS-1:0] write_blocked = write_block_i;

  // One verdict a cycle, for the micro-operation being loaded or else for
  // the one held, so both share the word selects below.
  reg check_pick;
  reg [PTR_W-1:0] check_dst;
  reg [PTR_W-1:0] check_src1;
  reg [PTR_W-1:0] check_src2;
  reg [PTR_W-1:0] check_guard_word;
  reg check_dst_pair;
  reg check_reads1;
  reg check_reads2;
  reg check_reads2_pair;
  reg check_writes;
  reg check_guard;
  reg check_fresh;
  reg check_scratch;
  wire load;

  always @(*) begin
    if (load) begin
      check_pick        = feed;
      check_dst         = next_dst;
      check_src1        = next_src1;
      check_src2        = next_src2;
      check_guard_word  = next_guard_word;
      check_dst_pair    = next_dst_pair;
      check_reads1      = next_reads1;
      check_reads2      = next_reads2;
      check_reads2_pair = next_reads2_pair;
      check_writes      = next_writes;
      check_guard       = next_guard;
      check_fresh       = next_fresh;
      check_scratch     = next_scratch;
    end else begin
      check_pick        = issue_pick_q;
      check_dst         = issue_dst_q;
      check_src1        = issue_src1_q;
      check_src2        = issue_src2_q;
      check_guard_word  = issue_guard_word_q;
      check_dst_pair    = issue_dst_pair_q;
      check_reads1      = issue_reads1_q;
      check_reads2      = issue_reads2_q;
      check_reads2_pair = issue_reads2_pair_q;
      check_writes      = issue_writes_q;
      check_guard       = issue_guard_q;
      check_fresh       = issue_fresh_q;
      check_scratch     = issue_scratch_q;
    end
  end

  // A slot linked to a deferred reshuffle touches no word of the range that
  // the other side of the link has not yet released. Only writes are held,
  // or for a widening reduction the reads after the first step, which
  // takes the seed.
  function automatic in_gate;
    input [PTR_W-1:0] word;
    input [PTR_W:0] lo;
    input [PTR_W:0] hi;
    begin
      in_gate = ({1'b0, word} >= lo) && ({1'b0, word} < hi);
    end
  endfunction

  // A reshuffle into a scratch word changes no word of the range, so the
  // gate leaves it out. The odd word of a widening MAC pair is gated too.
  wire check_gated = gate_en_i && (check_pick == gate_pick_i) &&
      !((UNIT == NK_VU_XL) && check_scratch) && ((check_writes && (in_gate(
      check_dst, gate_lo_i, gate_hi_i
  ) || (check_dst_pair && in_gate(
      {check_dst[PTR_W-1:1], 1'b1}, gate_lo_i, gate_hi_i
  )))) || (gate_reads_i && !check_fresh && ((check_reads1 && in_gate(
      check_src1, gate_lo_i, gate_hi_i
  )) || (check_reads2 && in_gate(
      check_src2, gate_lo_i, gate_hi_i
  )))));

  // A pair of destination words or of vs2 words always starts on an even
  // word, so each pair is selected once and its odd word taken from there.
  wire [1:0] check_dst_words = pair_blocked(write_blocked, check_dst);
  wire [1:0] check_src2_words = pair_blocked(read_blocked, check_src2);

  // A held slot issues nothing at all.
  wire check_held = hold_en_i && (check_pick == hold_pick_i);

  wire check_ok = !check_gated && !check_held && !(check_writes ? check_dst_words[check_dst[0]] : blocked(
      read_blocked, check_dst
  )) && !(check_dst_pair && check_dst_words[1]) && !(check_reads1 && blocked(
      read_blocked, check_src1
  )) && !(check_reads2 && check_src2_words[check_src2[0]]) &&
      !(check_reads2_pair && check_src2_words[1]) &&
      (vm_q[check_pick] || (read_blocked[1:0] == 2'b00)) && !(check_guard && blocked(
      write_blocked, check_guard_word
  ));

  // The verdict of the held candidate alone feeds only the bound checker,
  // which confirms that a verdict taken a cycle early still holds at issue.
  wire issue_gated = gate_en_i && (issue_pick_q == gate_pick_i) &&
      !((UNIT == NK_VU_XL) && issue_scratch_q) && ((issue_writes_q && (in_gate(
      issue_dst_q, gate_lo_i, gate_hi_i
  ) || (issue_dst_pair_q && in_gate(
      {issue_dst_q[PTR_W-1:1], 1'b1}, gate_lo_i, gate_hi_i
  )))) || (gate_reads_i && !issue_fresh_q && ((issue_reads1_q && in_gate(
      issue_src1_q, gate_lo_i, gate_hi_i
  )) || (issue_reads2_q && in_gate(
      issue_src2_q, gate_lo_i, gate_hi_i
  )))));

  wire issue_ok = !issue_gated && !(hold_en_i && (issue_pick_q == hold_pick_i)) && !(issue_writes_q ? blocked(
      write_blocked, issue_dst_q
  ) : blocked(
      read_blocked, issue_dst_q
  )) && !(issue_dst_pair_q && blocked(
      write_blocked, issue_dst_q + 1'b1
  )) && !(issue_reads1_q && blocked(
      read_blocked, issue_src1_q
  )) && !(issue_reads2_q && blocked(
      read_blocked, issue_src2_q
  )) && !(issue_reads2_pair_q && blocked(
      read_blocked, issue_src2_q + 1'b1
  )) && (vm_q[issue_pick_q] || (read_blocked[1:0] == 2'b00)) && !(issue_guard_q && blocked(
      write_blocked, issue_guard_word_q
  ));

  // ---------------------------------------------------------------- issue
  reg [DONE_PTR_W:0] done_count_q;

  wire port_free = !uop_valid_o || uop_ready_i;
  wire done_room = done_count_q < (DONE_DEPTH - 1);
  wire issue_scalar = cls_q[issue_pick_q] == NK_VC_XSCALAR;
  wire issue_held = (UNIT == NK_VU_XL) && issue_scalar && scalar_hold_i;
  wire go = issue_valid_q && issue_ready_q && port_free && done_room && !tail_go_i && !issue_held;
  assign load = feed_valid && (!issue_valid_q || go);
  wire feed_reduces = (cls_q[feed] == NK_VC_RED) || (cls_q[feed] == NK_VC_WRED);

  assign free_o       = port_free && done_room;
  assign check_slot_o = {UNIT, load ? feed : issue_pick_q};
  assign load_o       = load;
  assign load_pick_o  = feed;
  assign load_last_o  = load && next_last;
  assign load_tail_o  = load && next_last && feed_reduces;
  assign scalar_go_o  = go && issue_scalar;

  always @(posedge clk_i or negedge rst_ni) begin : slot_progress
    integer k;

    if (!rst_ni) begin
      for (k = 0; k < 2; k = k + 1) begin
        group_q[k] <= {GROUPS_W{1'b0}};
      end
      part_q      <= 2'b00;
      started_q   <= 2'b00;
      vs1_vec_q   <= 2'b00;
      ascalar_q   <= 2'b00;
      vm_q        <= 2'b11;
      mask_from_q <= 2'b00;
      mask_to_q   <= 2'b00;
      end_write_q <= 2'b00;
      scratch_q   <= 2'b00;
    end else begin
      if (load) begin
        started_q[feed] <= 1'b1;
        part_q[feed]    <= ((cls_q[feed] == NK_VC_NARROW) || (cls_q[feed] == NK_VC_WRED)) && !part_q[feed];
        if (next_step) begin
          group_q[feed] <= group_q[feed] + 1'b1;
        end
      end
      if (alloc_i) begin
        group_q[alloc_pick_i]     <= alloc_group_first_i;
        part_q[alloc_pick_i]      <= 1'b0;
        started_q[alloc_pick_i]   <= 1'b0;
        vs1_vec_q[alloc_pick_i]   <= alloc_vs1_vec_i;
        ascalar_q[alloc_pick_i]   <= alloc_ascalar_i;
        vm_q[alloc_pick_i]        <= alloc_vm_i;
        mask_from_q[alloc_pick_i] <= alloc_mask_from_i;
        mask_to_q[alloc_pick_i]   <= alloc_mask_to_i;
        end_write_q[alloc_pick_i] <= alloc_end_write_i;
        scratch_q[alloc_pick_i]   <= alloc_scratch_i;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : issue_state
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_ready_q <= 1'b0;
      issue_pick_q  <= 1'b0;
    end else begin
      if (load) begin
        issue_valid_q <= 1'b1;
        issue_pick_q  <= feed;
      end else if (go) begin
        issue_valid_q <= 1'b0;
      end
      issue_ready_q <= check_ok;
    end
  end

  always @(posedge clk_i) begin : issue_fields
    if (load) begin
      issue_dst_q         <= next_dst;
      issue_src1_q        <= next_src1;
      issue_src2_q        <= next_src2;
      issue_dst_pair_q    <= next_dst_pair;
      issue_reads1_q      <= next_reads1;
      issue_reads2_q      <= next_reads2;
      issue_reads2_pair_q <= next_reads2_pair;
      issue_writes_q      <= next_writes;
      issue_guard_q       <= next_guard;
      issue_guard_word_q  <= next_guard_word;
      issue_first_q       <= next_first;
      issue_fresh_q       <= next_fresh;
      issue_lane_last_q   <= next_lane_last;
      issue_src1_valid_q  <= next_src1_valid;
      issue_src2_valid_q  <= next_src2_valid;
      issue_insert_q      <= next_insert;
      issue_part_q        <= next_part;
      issue_shift_q       <= next_shift;
      issue_insert_pos_q  <= next_insert_pos;
      issue_vstart_q      <= next_vstart;
      issue_mask_index_q  <= next_mask_index;
      issue_last_q        <= next_last;
      issue_written_q     <= next_written;
      issue_read1_q       <= next_read1;
      issue_read2_q       <= next_read2;
      issue_scratch_q     <= next_scratch;
    end
  end

  // ==========================================================================
  // Micro-operation format
  // ==========================================================================

  // Fields that stay fixed for the life of a slot are read from the slot
  // behind the output register. A slot stays valid until the done of its
  // last micro-operation, so these fields hold still while one waits there.
  reg [UOP_W-1:0] issue_uop;
  reg [UOP_W-1:0] slot_uop;
  reg out_pick_q;
  reg out_tail_q;

  generate
    if (UNIT == NK_VU_XL) begin : g_xl_format
      always @(*) begin
        issue_uop                                 = {UOP_W{1'b0}};
        issue_uop[NK_XL_U_OP+:NK_XL_OP_W]         = op_q[issue_pick_q][NK_XL_OP_W-1:0];
        issue_uop[NK_XL_U_SEW+:NK_SEW_W]          = sew_q[issue_pick_q];
        issue_uop[NK_XL_U_TAG+:NK_LN_TAG_W]       = {1'b0, issue_pick_q};
        issue_uop[NK_XL_U_VD+:NK_VRF_ADDR_W]      = issue_dst_q[NK_VRF_ADDR_W-1:0];
        issue_uop[NK_XL_U_VS1+:NK_VRF_ADDR_W]     = issue_src1_q[NK_VRF_ADDR_W-1:0];
        issue_uop[NK_XL_U_VS2+:NK_VRF_ADDR_W]     = issue_src2_q[NK_VRF_ADDR_W-1:0];
        issue_uop[NK_XL_U_S1V]                    = issue_src1_valid_q;
        issue_uop[NK_XL_U_S2V]                    = issue_src2_valid_q;
        issue_uop[NK_XL_U_VM]                     = vm_q[issue_pick_q];
        issue_uop[NK_XL_U_FIRST]                  = issue_fresh_q;
        issue_uop[NK_XL_U_SHIFT+:NK_XL_SHIFT_W]   = issue_shift_q;
        issue_uop[NK_XL_U_INS]                    = issue_insert_q;
        issue_uop[NK_XL_U_INS_POS+:NK_XL_SHIFT_W] = issue_insert_pos_q;
        issue_uop[NK_XL_U_MIDX+:NK_LN_MIDX_W]     = issue_mask_index_q;
        issue_uop[NK_XL_U_VSTART+:NK_VSTART_W]    = issue_vstart_q;
        issue_uop[NK_XL_U_VL+:NK_VL_W]            = vl_q[issue_pick_q];
        issue_uop[NK_XL_U_SCR]                    = issue_scratch_q;

        // a reduction's final step carries none of these
        slot_uop                                  = {UOP_W{1'b0}};
        if (!out_tail_q) begin
          slot_uop[NK_XL_U_SCALAR+:64]       = scalar_q[out_pick_q];
          slot_uop[NK_XL_U_SEW_TO+:NK_SEW_W] = sew_to_q[out_pick_q];
          slot_uop[NK_XL_U_MASK]             = mask_from_q[out_pick_q];
          slot_uop[NK_XL_U_MASK_TO]          = mask_to_q[out_pick_q];
        end
      end
    end else begin : g_lane_format
      always @(*) begin
        issue_uop                              = {UOP_W{1'b0}};
        issue_uop[NK_LN_U_VD+:NK_VRF_ADDR_W]   = issue_dst_q[NK_VRF_ADDR_W-1:0];
        issue_uop[NK_LN_U_VS1+:NK_VRF_ADDR_W]  = issue_src1_q[NK_VRF_ADDR_W-1:0];
        issue_uop[NK_LN_U_VS2+:NK_VRF_ADDR_W]  = issue_src2_q[NK_VRF_ADDR_W-1:0];
        issue_uop[NK_LN_U_PART+:NK_LN_PART_W]  = issue_part_q;
        issue_uop[NK_LN_U_FIRST]               = issue_first_q;
        issue_uop[NK_LN_U_LAST]                = issue_lane_last_q;
        issue_uop[NK_LN_U_MIDX+:NK_LN_MIDX_W]  = issue_mask_index_q;
        issue_uop[NK_LN_U_VSTART+:NK_VSTART_W] = issue_vstart_q;
        issue_uop[NK_LN_U_SCR_OLD]             = issue_scratch_q;

        slot_uop                               = {UOP_W{1'b0}};
        slot_uop[NK_LN_U_SCALAR+:64]           = scalar_q[out_pick_q];
        slot_uop[NK_LN_U_OP+:NK_LN_OP_W]       = op_q[out_pick_q];
        slot_uop[NK_LN_U_SEW+:NK_SEW_W]        = sew_q[out_pick_q];
        slot_uop[NK_LN_U_VXRM+:NK_VXRM_W]      = vxrm_q[out_pick_q];
        slot_uop[NK_LN_U_TAG+:NK_LN_TAG_W]     = {UNIT[0], out_pick_q};
        slot_uop[NK_LN_U_ASCALAR]              = ascalar_q[out_pick_q];
        slot_uop[NK_LN_U_VM]                   = vm_q[out_pick_q];
        slot_uop[NK_LN_U_VL+:NK_VL_W]          = vl_q[out_pick_q];
        slot_uop[NK_LN_U_SCR_V0]               = scratch_q[out_pick_q];
      end
    end
  endgenerate

  // ==========================================================================
  // Output register and done FIFO
  // ==========================================================================

  // The done FIFO records, in issue order, the slot of each micro-operation
  // and the pointers that its done makes true. An entry is written when its
  // micro-operation enters the output register. The lanes answer only taken
  // micro-operations, so a done never reaches the entry of the one still
  // waiting there, and done_room leaves a place for it.
  reg [DONE_ENTRY_W-1:0] done_fifo_q[0:DONE_DEPTH-1];
  reg [DONE_PTR_W-1:0] done_rd_q;
  reg [DONE_PTR_W-1:0] done_wr_q;
  reg [UOP_W-1:0] out_uop_q;

  wire issue_reduces = (cls_q[issue_pick_q] == NK_VC_RED) || (cls_q[issue_pick_q] == NK_VC_WRED);
  wire issue_done_last = issue_last_q && !issue_reduces;
  wire [DONE_ENTRY_W-1:0] issue_entry = {
    issue_scalar,
    issue_done_last,
    !end_write_q[issue_pick_q] || issue_done_last,
    issue_read2_q,
    issue_read1_q,
    issue_written_q,
    UNIT,
    issue_pick_q
  };

  // a reduction's final step completes every pointer of its slot
  wire [DONE_ENTRY_W-1:0] tail_entry = {1'b0, 1'b1, 1'b1, 7'd64, 7'd64, 7'd64, tail_slot_i};

  wire take = uop_valid_o && uop_ready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_valid_o  <= 1'b0;
      out_pick_q   <= 1'b0;
      out_tail_q   <= 1'b0;
      done_rd_q    <= {DONE_PTR_W{1'b0}};
      done_wr_q    <= {DONE_PTR_W{1'b0}};
      done_count_q <= {(DONE_PTR_W + 1) {1'b0}};
    end else begin
      if (take) begin
        uop_valid_o <= 1'b0;
      end
      if (go || tail_go_i) begin
        uop_valid_o <= 1'b1;
        out_pick_q  <= tail_go_i ? tail_slot_i[0] : issue_pick_q;
        out_tail_q  <= tail_go_i;
        done_wr_q   <= done_wr_q + 1'b1;
      end
      if (done_i) begin
        done_rd_q <= done_rd_q + 1'b1;
      end
      done_count_q <= done_count_q + {{DONE_PTR_W{1'b0}}, take} - {{DONE_PTR_W{1'b0}}, done_i};
    end
  end

  always @(posedge clk_i) begin
    if (go || tail_go_i) begin
      out_uop_q <= tail_go_i ? tail_uop_i : issue_uop;
    end
    if (go || tail_go_i) begin
      done_fifo_q[done_wr_q] <= tail_go_i ? tail_entry : issue_entry;
    end
  end

  assign uop_o = out_uop_q | slot_uop;

  wire [DONE_ENTRY_W-1:0] done_entry = done_fifo_q[done_rd_q];

  assign done_slot_o     = done_entry[0+:SL_W];
  assign done_written_o  = done_entry[SL_W+:PTR_W];
  assign done_read1_o    = done_entry[SL_W+PTR_W+:PTR_W];
  assign done_read2_o    = done_entry[SL_W+2*PTR_W+:PTR_W];
  assign done_write_en_o = done_entry[SL_W+3*PTR_W];
  assign done_last_o     = done_entry[SL_W+3*PTR_W+1];
  assign done_scalar_o   = done_entry[SL_W+3*PTR_W+2];

  // every port uses part of the fields
  wire unused_fields = ^{
    issue_ok,
    alloc_dst_lo_i,
    alloc_src2_lo_i,
    out_tail_q,
    mask_from_q,
    mask_to_q,
    vxrm_q[0],
    vxrm_q[1],
    ascalar_q,
    issue_fresh_q,
    issue_first_q,
    issue_lane_last_q,
    issue_part_q,
    issue_src1_valid_q,
    issue_src2_valid_q,
    issue_insert_q,
    issue_shift_q,
    issue_insert_pos_q
  };

  // ==========================================================================
  // Final step of a reduction
  // ==========================================================================

  // The cross-lane port combines the lane accumulators into vd[0]; it takes
  // these fields of the reduction's slot.
  genvar pick;
  generate
    for (pick = 0; pick < 2; pick = pick + 1) begin : g_tail
      assign tail_info_o[pick*TAIL_INFO_W+:TAIL_INFO_W] = {
        vl_q[pick],
        sew_to_q[pick],
        cls_q[pick] == NK_VC_WRED,
        op_q[pick][2:0],
        vs2_q[pick],
        vs1_q[pick],
        vd_q[pick]
      };
    end
  endgenerate

endmodule

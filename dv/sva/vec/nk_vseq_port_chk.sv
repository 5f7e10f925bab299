// ============================================================================
// nk_vseq_port_chk.sv : candidate and issue assertions of one port
// ============================================================================

module nk_vseq_port_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] valid_i,
    input logic [1:0] issued_i,
    input logic       tail_go_i,
    input logic       go,
    input logic       load,
    input logic       feed,
    input logic       issue_valid_q,
    input logic       issue_pick_q,
    input logic       issue_ok,
    input logic [6:0] issue_dst_q,
    input logic [6:0] issue_src2_q,
    input logic       issue_dst_pair_q,
    input logic       issue_reads2_pair_q,
    input logic       done_i,
    input logic [3:0] done_count_q,
    input logic       cross_lane,
    input logic       alloc_i,
    input logic       alloc_pick_i,
    input logic [4:0] alloc_vd_i,
    input logic [4:0] alloc_vs2_i,
    input logic [6:0] alloc_dst_lo_i,
    input logic [6:0] alloc_src2_lo_i,
    input logic       uop_valid_o,
    input logic       out_pick_q,
    input logic       out_tail_q
);

  localparam int DF_DEPTH = 8;

  // ---------------------------------------------------------------- candidate
  // The hazard verdict of the held micro-operation was taken a cycle early;
  // the scoreboard only frees words, so it must still be clear when it
  // issues. The scoreboard answers for the held slot unless a new
  // micro-operation of the other slot is loaded in the same cycle.
  a_issue_still_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && (!load || (feed == issue_pick_q)) |-> issue_ok);
  a_issue_from_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go |-> issue_valid_q && valid_i[issue_pick_q]);
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(go && tail_go_i));
  a_load_from_feeding_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> valid_i[feed] && !issued_i[feed]);

  // ---------------------------------------------------------------- done FIFO
  a_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> done_count_q != 0);
  a_done_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_count_q <= DF_DEPTH);

  // ---------------------------------------------------------------- slot fields
  // The output register reads a slot's fixed fields from the slot, and the
  // step logic forms the low range ends from vd and vs2.
  a_slot_held_at_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    uop_valid_o && !out_tail_q |-> valid_i[out_pick_q] && !(alloc_i && (alloc_pick_i == out_pick_q)));
  a_dst_low_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_dst_lo_i == {1'b0, alloc_vd_i, 1'b0});
  // the hazard check takes the second word of a pair from an even pair
  a_dst_pair_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_q && issue_dst_pair_q |-> !issue_dst_q[0]);
  a_src2_pair_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_q && issue_reads2_pair_q |-> !issue_src2_q[0]);
  a_src2_low_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i && cross_lane |-> alloc_src2_lo_i == {1'b0, alloc_vs2_i, 1'b0});
endmodule

// ============================================================================
// nk_lane_test_chk.sv : checks on the lane test and the slice copy
// ============================================================================

// Lane test: starts only in an idle cycle with nothing offered, holds the
// readies low, writes nothing back, offers no reduction result and answers
// within the test limit.
module nk_lane_test_chk #(
    parameter int AWQ_CNT_W = 4,
    parameter int MWQ_CNT_W = 3,
    parameter int LIMIT = 64
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 busy_i,
    input logic                 sel_test_i,
    input logic                 on_test_i,
    input logic                 unit_idle_i,
    input logic                 uop_offered_i,
    input logic                 alu_ready_i,
    input logic                 mac_ready_i,
    input logic                 idle_i,
    input logic [AWQ_CNT_W-1:0] alu_wq_count_i,
    input logic [MWQ_CNT_W-1:0] mac_wq_count_i,
    input logic                 red_valid_i,
    input logic                 tst_done_i
);

  int busy_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_cycles <= 0;
    else busy_cycles <= busy_i ? busy_cycles + 1 : 0;
  end

  // ---------------------------------------------------------------- start
  a_test_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_i && !$past(
      busy_i
  )) |-> $past(
      unit_idle_i && !uop_offered_i
  ))
  else $error("test started with a micro-operation held or offered");

  a_test_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_test_i |-> busy_i)
  else $error("test clock selected outside a test");

  // ---------------------------------------------------------------- while running
  a_test_readies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_i |-> !(alu_ready_i || mac_ready_i))
  else $error("ALU or MAC ready during a test");

  a_test_not_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_i |-> !idle_i)
  else $error("lane reported idle during a test");

  a_test_no_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_i && $past(
      busy_i
  )) |-> ((alu_wq_count_i <= $past(
      alu_wq_count_i
  )) && (mac_wq_count_i <= $past(
      mac_wq_count_i
  ))))
  else $error("a write-back queue grew during a test");

  a_test_no_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_i |-> !red_valid_i)
  else $error("reduction partial result offered during a test");

  a_test_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_cycles <= LIMIT)
  else $error("test ran past its limit");

  // ---------------------------------------------------------------- answer
  a_answer_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tst_done_i |=> !tst_done_i)
  else $error("test answer longer than one cycle");

  a_answer_on_clk_i :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tst_done_i |-> !(busy_i || on_test_i))
  else $error("test answered before the unit was back on clk_i");

endmodule

// Slice copy: the engine's dones stay inside while the copy runs, every
// word is issued once and the copy ends with one done.
module nk_xlane_copy_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] state_q,
    input logic [6:0] issued_q,
    input logic [6:0] written_q,
    input logic       xl_done_o,
    input logic       copy_done_o,
    input logic       eng_valid_o,
    input logic       eng_ready_i
);

  localparam logic [1:0] CP_RUN = 2'd2;

  a_copy_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == CP_RUN) |-> !xl_done_o)
  else $error("cross-lane done during a slice copy");

  a_copy_issue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issued_q <= 7'd64) && (written_q <= issued_q))
  else $error("slice copy issued past 64 words or wrote more than it issued");

  a_copy_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_done_o |-> ($past(
      state_q
  ) == CP_RUN) && ($past(
      written_q
  ) == 7'd63))
  else $error("slice copy done before its 64th word");

  a_copy_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == CP_RUN && issued_q == 7'd64) |-> !(eng_valid_o && eng_ready_i))
  else $error("slice copy issued a 65th word");

endmodule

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

// Capture limit of the lane test: the select is dropped once the capture
// has not been seen within LIMIT cycles of the start, such a test answers
// FAIL, and the drain ends in the first cycle in which the units are empty.
module nk_lane_capture_chk #(
    parameter int LIMIT  = 32,
    parameter int WAIT_W = 6
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [       2:0] state_q,
    input logic [WAIT_W-1:0] wait_q,
    input logic              clock_on,
    input logic              captured_sync,
    input logic              sel_test_o,
    input logic              unit_idle_i,
    input logic              tst_done_o,
    input logic [       1:0] tst_result_o
);

  localparam logic [2:0] ST_ARMED = 3'd1;
  localparam logic [2:0] ST_RUN = 3'd2;
  localparam logic [2:0] ST_DRAIN = 3'd5;
  localparam logic [1:0] FAIL = 2'd1;

  int  select_cycles;
  bit  late;
  wire limit_hit = (state_q == ST_RUN) && (wait_q == LIMIT) && clock_on && !captured_sync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_cycles <= 0;
      late          <= 1'b0;
    end else begin
      select_cycles <= sel_test_o ? select_cycles + 1 : 0;
      if (state_q == ST_ARMED || tst_done_o) late <= 1'b0;
      else if (limit_hit) late <= 1'b1;
    end
  end

  a_capture_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_cycles <= LIMIT + 1)
  else $error("test select held past the capture limit");

  a_capture_limit_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) limit_hit |=> !sel_test_o)
  else $error("test select not dropped at the capture limit");

  a_capture_late_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tst_done_o && late) |-> (tst_result_o == FAIL))
  else $error("test whose capture was not seen in time answered other than FAIL");

  a_drain_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == ST_DRAIN && unit_idle_i) |=>
      (state_q != ST_DRAIN))
  else $error("drain went on with the units empty");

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

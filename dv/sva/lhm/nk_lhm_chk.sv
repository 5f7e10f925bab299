// ============================================================================
// nk_lhm_chk.sv : handshakes and invariants of the lane health monitor
// ============================================================================

module nk_lhm_chk #(
    parameter int FLIT_W = 143,
    parameter int DEPTH  = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              reg_valid,
    input logic              reg_ready,
    input logic [      52:0] reg_payload,
    input logic              hold,
    input logic              held,
    input logic              step_req,
    input logic [       3:0] step,
    input logic              step_ack,
    input logic              temp_req,
    input logic              temp_valid,
    input logic              tst_valid,
    input logic [       1:0] tst_cmd,
    input logic [       3:0] tst_tile,
    input logic [       2:0] tst_slot,
    input logic [       2:0] tst_word,
    input logic [      15:0] tst_done,
    input logic [      15:0] map_req,
    input logic [      18:0] map_payload,
    input logic [      15:0] map_ack,
    input logic [       4:0] irq_set,
    input logic              in_flit_valid,
    input logic [FLIT_W-1:0] in_flit,
    input logic              in_credit_valid,
    input logic [       1:0] in_credit_vc,
    input logic              out_flit_valid,
    input logic [FLIT_W-1:0] out_flit,
    input logic              out_credit_valid,
    input logic [       1:0] out_credit_vc,
    input logic [       8:0] table_used,
    input logic [       2:0] outstanding,
    input logic              drop,
    input logic              drop_fail,
    input logic              visit_start,
    input logic              visit_retest,
    input logic [       6:0] visit_lane,
    input logic              pend,
    input logic [       6:0] pend_lane,
    input logic              image_ok
);

  localparam int TYPE = 128;
  localparam int VNET = 130;
  localparam int VC = 131;
  localparam logic [1:0] HEAD = 2'd0;
  localparam logic [1:0] TAIL = 2'd2;
  localparam logic [1:0] ARM = 2'd1;
  localparam logic [1:0] ABORT = 2'd2;

  // ---------------------------------------------------------------- reset
  quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !step_req && !temp_req && !tst_valid && map_req == '0 &&
                   !out_flit_valid && !in_credit_valid && !reg_ready && irq_set == '0 && !held);

  // ---------------------------------------------------------------- schedule
  visit_needs_checked_image :
  assert property (@(posedge clk_i) disable iff (!rst_ni) visit_start |-> image_ok);

  pending_retest_goes_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   visit_start && pend |-> visit_retest && visit_lane == pend_lane);

  retest_visit_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) visit_start && visit_retest |-> pend);

  // ---------------------------------------------------------------- configuration port
  reg_ready_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ready |-> reg_valid);
  reg_ready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ready |=> !reg_ready);
  reg_bus_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    reg_valid && !reg_ready |=> reg_valid && $stable(
      reg_payload
  ));

  // ---------------------------------------------------------------- clock step
  step_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_req && !step_ack |=> step_req && $stable(
      step
  ));
  step_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(step_ack) |-> ##2 !step_req);
  step_new_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(step_req) |-> !step_ack);
  step_ack_follows :
  assume property (@(posedge clk_i) disable iff (!rst_ni) $rose(step_ack) |-> step_req);

  // ---------------------------------------------------------------- temperature
  temp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) temp_req && !temp_valid && !$past(
      temp_valid
  ) |=> temp_req);
  temp_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) temp_req && temp_valid |-> ##2 !temp_req);
  temp_no_rise_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) temp_valid |-> !$rose(temp_req));

  // ---------------------------------------------------------------- test bus
  // armed runs from an ARM to the cycle after its answer, when nk_lhm has seen it.
  logic       armed;
  logic       answered;
  int         aborts;
  logic [7:0] words_sent;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed      <= 1'b0;
      answered   <= 1'b0;
      aborts     <= 0;
      words_sent <= 8'd0;
    end else begin
      answered <= tst_done != '0;
      if (tst_valid && tst_cmd == 2'd0) begin
        words_sent <= ((tst_word == 3'd0) ? 8'd0 : words_sent) | (8'd1 << tst_word);
      end
      if (tst_valid && tst_cmd == ARM) begin
        armed  <= 1'b1;
        aborts <= 0;
      end else if (answered) begin
        armed <= 1'b0;
      end
      if (tst_valid && tst_cmd == ABORT) begin
        aborts <= aborts + 1;
      end
    end
  end

  tst_cmd_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tst_valid |-> tst_cmd != 2'd3);
  tst_word_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tst_valid && tst_cmd == 2'd0 && tst_word != 3'd0 |->
      !words_sent[tst_word]);
  tst_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tst_valid |-> tst_slot <= 3'd4);
  tst_arm_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tst_valid && tst_cmd == ARM |-> !step_req && !step_ack);
  tst_only_abort_when_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tst_valid && armed |-> tst_cmd == ABORT);
  tst_abort_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tst_valid && tst_cmd == ABORT |-> armed && aborts == 0);
  tst_lane_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed |-> $stable(
      tst_tile
  ) && $stable(
      tst_slot
  ));
  tst_step_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed |-> !step_req);
  tst_answer_armed :
  assume property (@(posedge clk_i) disable iff (!rst_ni) tst_done != '0 |-> armed && !answered);
  tst_answer_one :
  assume property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tst_done));

  // ---------------------------------------------------------------- lane map requests
  map_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(map_req));
  map_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (map_req & ~map_ack) != '0 |=> map_req == $past(
      map_req
  ) && $stable(
      map_payload
  ));
  map_new_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (map_req & ~$past(
      map_req
  ) & map_ack) == '0);
  map_ack_follows :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (map_ack & ~$past(
      map_ack
  ) & ~map_req) == '0);

  // ---------------------------------------------------------------- partition hold
  held_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held |-> $past(hold));
  held_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held |-> outstanding == 3'd0);

  // ---------------------------------------------------------------- history table
  table_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_used <= 9'd256);
  outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= 3'd4);
  fail_never_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> !drop_fail);

  // ---------------------------------------------------------------- mesh link
  int   occupancy[4];
  int   credits  [4];
  logic open_q   [2];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      occupancy = '{0, 0, 0, 0};
      credits   = '{DEPTH, DEPTH, DEPTH, DEPTH};
      open_q    = '{1'b0, 1'b0};
    end else begin
      if (in_flit_valid) begin
        occupancy[{in_flit[VNET], in_flit[VC]}]++;
        in_overflow :
        assert (occupancy[{in_flit[VNET], in_flit[VC]}] <= DEPTH)
        else $error("ejection buffer overflow");
      end
      if (in_credit_valid) begin
        occupancy[in_credit_vc]--;
        in_underflow :
        assert (occupancy[in_credit_vc] >= 0)
        else $error("credit without a flit");
      end
      if (out_flit_valid) begin
        credits[{out_flit[VNET], out_flit[VC]}]--;
        credit_spent :
        assert (credits[{out_flit[VNET], out_flit[VC]}] >= 0)
        else $error("flit sent without a credit");
        out_request_vnet :
        assert (out_flit[VNET] == 1'b0)
        else $error("flit sent on the response vnet");
        if (out_flit[TYPE+:2] == HEAD) begin
          out_head_first :
          assert (!open_q[out_flit[VC]])
          else $error("head flit inside a packet");
          open_q[out_flit[VC]] = 1'b1;
        end else begin
          out_tail_closes :
          assert (out_flit[TYPE+:2] == TAIL && open_q[out_flit[VC]])
          else $error("history write is not one head and one tail flit");
          open_q[out_flit[VC]] = 1'b0;
        end
      end
      if (out_credit_valid) begin
        credits[out_credit_vc]++;
        credit_bound :
        assert (credits[out_credit_vc] <= DEPTH)
        else $error("credit counter past %0d", DEPTH);
      end
    end
  end

endmodule

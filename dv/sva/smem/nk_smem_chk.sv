// ============================================================================
// nk_smem_chk.sv : tile port and home handshake checks
// ============================================================================

module nk_smem_chk (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          run_q,
    input logic [   6:0] grant,
    input logic          dreq_valid_i,
    input logic          dreq_ready_o,
    input logic          dreq_fault_o,
    input logic          dreq_take,
    input logic [   7:0] amo_valid,
    input logic [ 112:0] dreq_payload,
    input logic          drsp_valid_o,
    input logic          ireq_valid_i,
    input logic          ireq_ready_o,
    input logic [  39:0] ireq_addr_i,
    input logic          irsp_valid_o,
    input logic [   1:0] irsp_beat_o,
    input logic          vlreq_valid_i,
    input logic          vlreq_ready_o,
    input logic          vlreq_fault_o,
    input logic          vlreq_we_i,
    input logic [ 620:0] vlreq_payload,
    input logic          vlrsp_valid_o,
    input logic          vrreq_valid_i,
    input logic          vrreq_ready_o,
    input logic [ 626:0] vrreq_payload,
    input logic          tpreq_valid_o,
    input logic          tpreq_ready_i,
    input logic [ 628:0] tpreq_payload,
    input logic          tprsp_valid_i,
    input logic          tprsp_ready_o,
    input logic [ 138:0] tprsp_payload,
    input logic [   3:0] hreq_valid_i,
    input logic [   3:0] hreq_ready_o,
    input logic [2511:0] hreq_payload,
    input logic [   3:0] hrsp_space_i,
    input logic [   3:0] hrsp_valid_o,
    input logic [   3:0] home_cancel,
    input logic [  31:0] home_want,
    input logic [   7:0] bank_valid
);

  // ---------------------------------------------------------------- request handshakes
  a_dreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dreq_valid_i && !dreq_ready_o) |=> (dreq_valid_i && $stable(
      dreq_payload
  )))
  else $error("core request dropped or changed before ready");

  a_ireq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ireq_valid_i && !ireq_ready_o) |=> (ireq_valid_i && $stable(
      ireq_addr_i
  )))
  else $error("refill request dropped or changed before ready");

  a_vlreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (vlreq_valid_i && !vlreq_ready_o) |=> (vlreq_valid_i && $stable(
      vlreq_payload
  )))
  else $error("vector local request dropped or changed before ready");

  a_vrreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (vrreq_valid_i && !vrreq_ready_o) |=> (vrreq_valid_i && $stable(
      vrreq_payload
  )))
  else $error("vector remote request dropped or changed before ready");

  a_tpreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tpreq_valid_o && !tpreq_ready_i) |=> (tpreq_valid_o && $stable(
      tpreq_payload
  )))
  else $error("NI request dropped or changed before ready");

  a_tprsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tprsp_valid_i && !tprsp_ready_o) |=> (tprsp_valid_i && $stable(
      tprsp_payload
  )))
  else $error("NI response beat dropped or changed before ready");

  a_hreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((hreq_valid_i & ~hreq_ready_o) != 4'b0)
      |=> (((hreq_valid_i & $past(
      hreq_valid_i & ~hreq_ready_o
  )) == $past(
      hreq_valid_i & ~hreq_ready_o
  ))))
  else $error("home request dropped before ready");

  // ---------------------------------------------------------------- vector local registers
  // Requests taken and not yet granted. The ready of the port is a
  // flip-flop, high while at most one of them waits.
  logic [1:0] vl_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) vl_waiting_q <= '0;
    else
      vl_waiting_q <= vl_waiting_q + 2'((vlreq_valid_i && vlreq_ready_o && !vlreq_fault_o) ? 1 : 0)
                    - 2'(grant[2] ? 1 : 0);
  end

  a_vl_ready_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_q |-> (vlreq_ready_o == (vl_waiting_q < 2'd2)))
  else $error("vector local ready not set exactly while a register is free");

  a_vl_waiting_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vl_waiting_q <= 2'd2)
  else $error("more vector local requests taken than the two registers hold");

  a_vl_grant_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant[2] |-> (vl_waiting_q != 2'd0))
  else $error("vector local grant with no request taken");

  c_vl_second :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (vl_waiting_q == 2'd2) && grant[2]);

  // ---------------------------------------------------------------- faults and reset
  a_fault_not_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dreq_valid_i && dreq_fault_o) |-> !dreq_take)
  else $error("blocked core request taken into the request register");

  a_one_amo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(amo_valid))
  else $error("two AMOs in the modify stage share the AMO unit");

  // The vector local ready is a flip-flop. A simulation that starts with
  // rst_ni already low gives its asynchronous reset no edge, so it is reset
  // only by the first clock edge, and the check starts after it.
  logic clocked_q = 1'b0;

  always_ff @(posedge clk_i) clocked_q <= 1'b1;

  a_idle_before_run :
  assert property (@(posedge clk_i)
      (clocked_q && !run_q) |-> !(dreq_ready_o || ireq_ready_o || vlreq_ready_o || vrreq_ready_o
                   || tprsp_ready_o || (hreq_ready_o != 4'b0)))
  else $error("a port accepted a transfer before the first cycle of operation");

  // ---------------------------------------------------------------- local response timing
  a_core_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant[0] |-> ##2 drsp_valid_o)
  else $error("local core response not two cycles after the grant");

  a_refill_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant[1] |-> ##2 (irsp_valid_o && (irsp_beat_o == 2'd0)))
  else $error("local refill beat 0 not two cycles after the grant");

  a_vector_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant[2] && !vlreq_we_i) |-> ##2 vlrsp_valid_o)
  else $error("local vector read data not two cycles after the grant");

  a_home_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((hreq_ready_o & ~hrsp_space_i) == 4'b0))
  else $error("home request granted without response space");

  // A grant withdrawn for lack of response space reaches no bank
  logic [7:0] cancel_banks;

  always_comb begin
    cancel_banks = '0;
    for (int p = 0; p < 4; p++) if (home_cancel[p]) cancel_banks |= home_want[p*8+:8];
  end

  a_home_cancel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((home_cancel & hreq_ready_o) == 4'b0) && ((cancel_banks & bank_valid) == 8'b0))
  else $error("withdrawn home grant answered or sent to a bank");

  c_home_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) home_cancel != 4'b0);

  a_home_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hreq_ready_o != 4'b0) |-> ##2 ((hrsp_valid_o & $past(
      hreq_ready_o, 2
  )) == $past(
      hreq_ready_o, 2
  )))
  else $error("home response not two cycles after the grant");

endmodule

// ============================================================================
// nk_vseq_chk.sv : vector sequencer handshake and queue assertions
// ============================================================================

module nk_vseq_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         vd_valid_i,
    input logic         vd_ready_o,
    input logic         vd_illegal_o,
    input logic         vc_valid_i,
    input logic         vc_ready_o,
    input logic         vr_valid_o,
    input logic         vr_ready_i,
    input logic [  4:0] vr_rd_o,
    input logic [ 63:0] vr_data_o,
    input logic         hold_i,
    input logic         ck_valid_o,
    input logic         ck_ready_i,
    input logic         ck_store_o,
    input logic [ 63:0] ck_base_o,
    input logic [  9:0] ck_evl_o,
    input logic         vm_chk_valid_i,
    input logic         lx_valid_o,
    input logic         lx_ready_i,
    input logic [  4:0] lx_vreg_o,
    input logic [ 23:0] lx_layout_o,
    input logic         lx_vm_o,
    input logic         alu_valid_o,
    input logic         alu_ready_i,
    input logic [129:0] alu_uop_o,
    input logic         mac_valid_o,
    input logic         mac_ready_i,
    input logic [129:0] mac_uop_o,
    input logic         xl_valid_o,
    input logic         xl_ready_i,
    input logic [136:0] xl_uop_o,
    input logic [  3:0] q_count_q,
    input logic         q_push,
    input logic         q_pop
);

  localparam int QD = 8;

  // ---------------------------------------------------------------- quiet in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      a_reset_quiet :
      assert (!vr_valid_o && !lx_valid_o && !alu_valid_o && !mac_valid_o && !xl_valid_o)
      else $error("nk_vseq drives a request while in reset");
    end
  end

  // ---------------------------------------------------------------- held requests
  a_vr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vr_valid_o && !vr_ready_i |=> vr_valid_o && $stable(
      vr_rd_o
  ) && $stable(
      vr_data_o
  ));
  a_lx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lx_valid_o && !lx_ready_i |=> lx_valid_o && $stable(
      lx_vreg_o
  ) && $stable(
      lx_layout_o
  ) && $stable(
      lx_vm_o
  ));
  a_alu_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alu_valid_o && !alu_ready_i |=> alu_valid_o && $stable(
      alu_uop_o
  ));
  a_mac_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mac_valid_o && !mac_ready_i |=> mac_valid_o && $stable(
      mac_uop_o
  ));
  a_xl_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xl_valid_o && !xl_ready_i |=> xl_valid_o && $stable(
      xl_uop_o
  ));

  // The check request is combinational from the dispatch port, so it holds
  // for as long as the core holds its instruction, unless a partition hold
  // withdraws it before the check has begun.
  a_ck_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ck_valid_o && !ck_ready_i && vd_valid_i ##1 vd_valid_i && !hold_i |-> ck_valid_o && $stable(
      ck_store_o
  ) && $stable(
      ck_base_o
  ) && $stable(
      ck_evl_o
  ));
  a_no_check_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !ck_valid_o);
  a_ck_with_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ck_valid_o && ck_ready_i |-> vd_valid_i && vd_ready_o && !vd_illegal_o);

  // ---------------------------------------------------------------- one check result per request
  int checks_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checks_open <= 0;
    else checks_open <= checks_open + int'(ck_valid_o && ck_ready_i) - int'(vm_chk_valid_i);
  end

  a_check_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vm_chk_valid_i |-> checks_open > 0);
  a_check_one_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checks_open <= 1);

  // ---------------------------------------------------------------- queue
  a_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_push |-> (q_count_q < QD) || q_pop);
  a_queue_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_pop |-> q_count_q != 0);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_count_q <= QD);

  // ---------------------------------------------------------------- CSR access only when idle
  a_csr_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vc_ready_o |-> vc_valid_i && q_count_q == 0);
  a_no_dispatch_during_csr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vc_valid_i |-> !vd_ready_o);

endmodule

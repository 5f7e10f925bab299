// ============================================================================
// nk_vlsu_chk.sv : vector load/store unit port and FIFO assertions
// ============================================================================

module nk_vlsu_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         core_st_pending_i,
    input logic         ck_valid_i,
    input logic         ck_ready_o,
    input logic         vm_chk_valid_o,
    input logic         vm_chk_fault_o,
    input logic [  3:0] vm_chk_cause_o,
    input logic         vm_busy_o,
    input logic         lx_valid_i,
    input logic         lx_ready_o,
    input logic [  1:0] lx_done_o,
    input logic         vlreq_valid_o,
    input logic         vlreq_ready_i,
    input logic         vlreq_we_o,
    input logic [ 39:0] vlreq_addr_o,
    input logic [  3:0] vlreq_count_o,
    input logic [ 63:0] vlreq_mask_o,
    input logic [511:0] vlreq_wdata_o,
    input logic         vlreq_fault_i,
    input logic         vlgrant_i,
    input logic [ 44:0] vlgrant_tag_i,
    input logic         vlrsp_valid_i,
    input logic         vrreq_valid_o,
    input logic         vrreq_ready_i,
    input logic [  3:0] vrreq_op_o,
    input logic [ 39:0] vrreq_addr_o,
    input logic [  2:0] vrreq_size_o,
    input logic [ 63:0] vrreq_mask_o,
    input logic [  3:0] vrreq_id_o,
    input logic         vrreq_fault_i,
    input logic         ls_rd_valid_o,
    input logic         ls_rd_ready_i,
    input logic [  5:0] ls_rd_addr_o,
    input logic         ls_rd_data_valid_i,
    input logic         ls_wr_valid_o,
    input logic         ls_wr_ready_i,
    input logic [  5:0] ls_wr_addr_o,
    input logic [255:0] ls_wr_data_o,
    input logic [ 31:0] ls_wr_be_o,
    input logic [  3:0] wf_count_q,
    input logic [  2:0] tf_count_q,
    input logic [  2:0] q_count_q,
    input logic [  1:0] xs_valid_q,
    input logic         d2_valid_q,
    input logic         d1_valid_q,
    input logic         lr_full_q,
    input logic         lr_store_q,
    input logic         lr_elem_q,
    input logic         rq_elem_q,
    input logic         el_local2_q,
    input logic         el_flight_q,
    input logic         el_ans_valid
);

  localparam int WF_DEPTH = 6;
  localparam int TF_DEPTH = 4;
  localparam int QD = 4;

  // ---------------------------------------------------------------- quiet in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      a_reset_quiet :
      assert (!vlreq_valid_o && !vrreq_valid_o && !ls_rd_valid_o && !ls_wr_valid_o && !vm_chk_valid_o)
      else $error("nk_vlsu drives a request while in reset");
    end
  end

  // ---------------------------------------------------------------- held requests
  a_vlreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlreq_valid_o && !vlreq_ready_i |=> vlreq_valid_o && $stable(
      vlreq_we_o
  ) && $stable(
      vlreq_addr_o
  ) && $stable(
      vlreq_count_o
  ) && $stable(
      vlreq_mask_o
  ) && $stable(
      vlreq_wdata_o
  ));
  a_vrreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vrreq_valid_o && !vrreq_ready_i |=> vrreq_valid_o && $stable(
      vrreq_op_o
  ) && $stable(
      vrreq_addr_o
  ) && $stable(
      vrreq_mask_o
  ) && $stable(
      vrreq_id_o
  ));
  a_ls_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ls_rd_valid_o && !ls_rd_ready_i |=> ls_rd_valid_o && $stable(
      ls_rd_addr_o
  ));
  a_ls_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ls_wr_valid_o && !ls_wr_ready_i |=> ls_wr_valid_o && $stable(
      ls_wr_addr_o
  ) && $stable(
      ls_wr_data_o
  ) && $stable(
      ls_wr_be_o
  ));

  // ---------------------------------------------------------------- request shape
  a_vlreq_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlreq_valid_o |-> vlreq_count_o != 4'd0 && vlreq_count_o <= 4'd8 && vlreq_addr_o[2:0] == 3'd0);
  a_vlreq_read_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlreq_valid_o && !vlreq_we_o |-> vlreq_count_o <= 4'd5);
  a_vrreq_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vrreq_valid_o |-> (vrreq_addr_o[5:0] & ~(6'h3f << vrreq_size_o)) == 6'd0);
  a_vrreq_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vrreq_valid_o |-> vrreq_size_o == 3'd6 || vrreq_size_o <= 3'd3);

  // A group or block request lies in a range that the element check passed
  // whole, under the same windows, so the port never blocks it. Element
  // requests are answered one at a time and their blocks are reported.
  a_local_group_not_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlreq_valid_o && vlreq_ready_i && !lr_elem_q |-> !vlreq_fault_i);
  a_remote_block_not_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vrreq_valid_o && vrreq_ready_i && !rq_elem_q |-> !vrreq_fault_i);
  a_element_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) el_ans_valid |-> el_flight_q);
  a_element_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lr_full_q && lr_elem_q && vrreq_valid_o && rq_elem_q));

  // ---------------------------------------------------------------- local response timing
  // Read data follows the grant of a taken read by two cycles.
  a_local_response_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vlgrant_i && vlgrant_tag_i[44] |-> ##2 vlrsp_valid_i);
  a_local_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##2 vlrsp_valid_i |-> $past(
      vlgrant_i && vlgrant_tag_i[44], 2
  ));
  a_local_response_has_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vlrsp_valid_i |-> d2_valid_q || el_local2_q);

  // ---------------------------------------------------------------- FIFOs
  a_write_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wf_count_q <= WF_DEPTH);
  a_write_fifo_covers_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(wf_count_q) + int'(d1_valid_q) + int'(d2_valid_q) + int'(lr_full_q && !lr_store_q && !lr_elem_q)
      <= WF_DEPTH);
  a_read_tokens_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tf_count_q <= TF_DEPTH);
  a_read_data_has_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ls_rd_data_valid_i |-> tf_count_q != 0);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_count_q <= QD);

  // ---------------------------------------------------------------- checks and completion
  int checks_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checks_open <= 0;
    else checks_open <= checks_open + int'(ck_valid_i && ck_ready_o) - int'(vm_chk_valid_o);
  end

  a_check_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vm_chk_valid_o |-> checks_open > 0);
  a_fault_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vm_chk_valid_o && vm_chk_fault_o |-> vm_chk_cause_o inside {4'd4, 4'd5, 4'd6, 4'd7});
  a_busy_while_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checks_open > 0 |-> vm_busy_o);
  a_busy_while_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_count_q != 0 |-> vm_busy_o);
  a_no_start_over_scalar_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_st_pending_i |-> !lx_ready_o);
  a_no_check_over_scalar_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_st_pending_i |-> !ck_ready_o);
  a_done_has_instruction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lx_done_o & ~xs_valid_q) == 2'b00);

endmodule

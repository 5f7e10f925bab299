// ============================================================================
// nk_core_lsu_chk.sv : load table and store count assertions
// ============================================================================

module nk_core_lsu_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        dreq_valid_o,
    input logic        dreq_ready_i,
    input logic [ 3:0] dreq_op_o,
    input logic [ 2:0] dreq_size_o,
    input logic [39:0] dreq_addr_o,
    input logic [ 1:0] dreq_id_o,
    input logic        dreq_fault_i,
    input logic        drsp_valid_i,
    input logic        drsp_store_i,
    input logic [ 1:0] drsp_id_i,
    input logic [ 3:0] lt_valid_q,
    input logic [ 3:0] lt_due_q,
    input logic [ 3:0] lt_now_q,
    input logic [ 5:0] st_count_q,
    input logic        pd_valid_q,
    input logic        pd_shown_q,
    input logic        vm_ld_pending_i,
    input logic        vm_st_pending_i,
    input logic [39:0] vm_ld_lo_i,
    input logic [39:0] vm_ld_hi_i,
    input logic [39:0] vm_st_lo_i,
    input logic [39:0] vm_st_hi_i
);

  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd2;
  localparam int ST_MAX = 63;

  wire hs = dreq_valid_o && dreq_ready_i && !dreq_fault_i;

  // ---------------------------------------------------------------- load table
  a_lt_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hs && dreq_op_o != OP_WRITE |-> !lt_valid_q[dreq_id_o]);
  a_lt_rsp_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drsp_valid_i && !drsp_store_i |-> lt_valid_q[drsp_id_i]);

  // A local load accepted two cycles ago must be answered now, because a
  // consumer may already have been let through on that promise.
  for (genvar e = 0; e < 4; e++) begin : g_entry
    a_lt_due_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lt_now_q[e] && lt_valid_q[e] |-> drsp_valid_i && !drsp_store_i && drsp_id_i == e);
  end

  // ---------------------------------------------------------------- store count
  a_st_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drsp_valid_i && drsp_store_i |-> st_count_q != 6'd0 || (hs && dreq_op_o == OP_WRITE));
  a_st_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hs && dreq_op_o == OP_WRITE |-> st_count_q != ST_MAX[5:0]);

  // ---------------------------------------------------------------- vector ordering
  wire [39:0] last = dreq_addr_o + (40'd1 << dreq_size_o) - 40'd1;
  wire ld_overlap = vm_ld_pending_i && dreq_addr_o <= vm_ld_hi_i && last >= vm_ld_lo_i;
  wire st_overlap = vm_st_pending_i && dreq_addr_o <= vm_st_hi_i && last >= vm_st_lo_i;

  a_vm_load_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hs && dreq_op_o == OP_READ |-> !ld_overlap && !st_overlap);
  c_vm_load_beside_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hs && dreq_op_o == OP_READ && vm_st_pending_i);

  a_vm_store_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hs && dreq_op_o != OP_READ |-> !vm_ld_pending_i && !vm_st_pending_i);

  // ---------------------------------------------------------------- pending request
  a_pd_shown_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pd_valid_q && pd_shown_q |-> dreq_valid_o);

endmodule

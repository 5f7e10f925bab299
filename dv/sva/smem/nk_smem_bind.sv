// ============================================================================
// nk_smem_bind.sv : bind statements of the tile memory checkers
// ============================================================================

bind nk_smem nk_smem_chk u_nk_smem_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .run_q(run_q),
    .grant(grant),
    .dreq_valid_i(dreq_valid_i),
    .dreq_ready_o(dreq_ready_o),
    .dreq_fault_o(dreq_fault_o),
    .dreq_payload({dreq_op_i, dreq_size_i, dreq_addr_i, dreq_wdata_i, dreq_id_i}),
    .drsp_valid_o(drsp_valid_o),
    .ireq_valid_i(ireq_valid_i),
    .ireq_ready_o(ireq_ready_o),
    .ireq_addr_i(ireq_addr_i),
    .irsp_valid_o(irsp_valid_o),
    .irsp_beat_o(irsp_beat_o),
    .vlreq_valid_i(vlreq_valid_i),
    .vlreq_ready_o(vlreq_ready_o),
    .vlreq_fault_o(vlreq_fault_o),
    .vlreq_we_i(tp_op[11:8] == 4'd2),
    .dreq_take(u_tport.d_take),
    .amo_valid(amo_valid),
    .vlreq_payload({vlreq_we_i, vlreq_addr_i, vlreq_count_i, vlreq_mask_i, vlreq_wdata_i}),
    .vlrsp_valid_o(vlrsp_valid_o),
    .vrreq_valid_i(vrreq_valid_i),
    .vrreq_ready_o(vrreq_ready_o),
    .vrreq_payload({
      vrreq_op_i, vrreq_size_i, vrreq_addr_i, vrreq_mask_i, vrreq_wdata_i, vrreq_id_i
    }),
    .tpreq_valid_o(tpreq_valid_o),
    .tpreq_ready_i(tpreq_ready_i),
    .tpreq_payload({
      tpreq_src_o, tpreq_id_o, tpreq_op_o, tpreq_size_o, tpreq_addr_o, tpreq_mask_o, tpreq_wdata_o
    }),
    .tprsp_valid_i(tprsp_valid_i),
    .tprsp_ready_o(tprsp_ready_o),
    .tprsp_payload({
      tprsp_src_i, tprsp_id_i, tprsp_store_i, tprsp_beat_i, tprsp_last_i, tprsp_data_i, tprsp_err_i
    }),
    .hreq_valid_i(hreq_valid_i),
    .hreq_ready_o(hreq_ready_o),
    .hreq_payload({
      hreq_op_i, hreq_size_i, hreq_addr_i, hreq_mask_i, hreq_wdata_i, hreq_hart_i, hreq_is_hart_i
    }),
    .hrsp_space_i(hrsp_space_i),
    .hrsp_valid_o(hrsp_valid_o),
    .home_cancel(home_cancel),
    .home_want(home_want),
    .bank_valid(bank_valid)
);

bind nk_smem_bank nk_smem_bank_chk u_nk_smem_bank_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .g_valid_i   (g_valid_i),
    .g_row_i     (g_row_i),
    .busy_o      (busy_o),
    .hold_valid_o(hold_valid_o),
    .hold_row_o  (hold_row_o),
    .w_we_q      (w_we_q),
    .m_valid_q   (m_valid_q),
    .m_rmw_q     (m_rmw_q),
    .m_row_q     (m_row_q),
    .w_row_q     (w_row_q)
);

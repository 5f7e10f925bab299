// ============================================================================
// nk_ni_bind.sv : bind statements of the NI checkers
// ============================================================================

bind nk_ni nk_ni_chk u_nk_ni_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_i(cfg_i),
    .tile_id_i(tile_id_i),
    .tpreq_valid_i(tpreq_valid_i),
    .tpreq_ready_o(tpreq_ready_o),
    .tpreq_fields_i({tpreq_op_i, tpreq_size_i, tpreq_addr_i, tpreq_src_i[0]}),
    .tprsp_valid_o(tprsp_valid_o),
    .tprsp_ready_i(tprsp_ready_i),
    .tprsp_fields_o({
      tprsp_src_o, tprsp_id_o, tprsp_store_o, tprsp_beat_o, tprsp_last_o, tprsp_data_o, tprsp_err_o
    }),
    .lnk_out_valid_o(lnk_out_valid_o),
    .lnk_out_flit_o(lnk_out_flit_o),
    .lnk_out_credit_valid_i(lnk_out_credit_valid_i),
    .lnk_out_credit_vc_i(lnk_out_credit_vc_i),
    .lnk_in_valid_i(lnk_in_valid_i),
    .lnk_in_flit_i(lnk_in_flit_i),
    .lnk_in_credit_valid_o(lnk_in_credit_valid_o),
    .lnk_in_credit_vc_o(lnk_in_credit_vc_o),
    .hreq_valid_o(hreq_valid_o),
    .hreq_ready_i(hreq_ready_i),
    .hreq_op_o(hreq_op_o),
    .hreq_size_o(hreq_size_o),
    .hreq_addr_o(hreq_addr_o),
    .hreq_mask_o(hreq_mask_o),
    .hrsp_space_o(hrsp_space_o),
    .hrsp_valid_i(hrsp_valid_i),
    .hrsp_status_i(hrsp_status_i),
    .err_valid_o(err_valid_o),
    .err_ready_i(err_ready_i),
    .err_fields_o({err_kind_o, err_op_o, err_node_o, err_part_o, err_addr_o}),
    .credit_0_i(credit_q[0]),
    .credit_1_i(credit_q[1]),
    .credit_2_i(credit_q[2]),
    .credit_3_i(credit_q[3]),
    .owed_0_i(owed_q[0]),
    .owed_1_i(owed_q[1]),
    .owed_2_i(owed_q[2]),
    .owed_3_i(owed_q[3]),
    .issue_count_i(u_req.issue_count_q),
    .done_count_i(u_rsp.done_count_q),
    .out_count_i(u_rsp.out_count_q),
    .tracker_valid_i(u_rsp.tracker_valid_q),
    .idle_o(idle_o)
);

bind nk_ni_home nk_ni_home_chk u_nk_ni_home_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flit_valid_i   (flit_valid_i),
    .flit_level_i   (in_level),
    .eject_count_0_i(eject_count_q[0]),
    .eject_count_1_i(eject_count_q[1]),
    .eject_pop_i    (eject_pop),
    .queue_count_i  ({queue_count_q[3], queue_count_q[2], queue_count_q[1], queue_count_q[0]}),
    .open_i         (open_q),
    .sort_go_i      (sort_go),
    .sort_head_i    (sort_head),
    .sort_part_i    (sort_part)
);

bind nk_ni_hrsp nk_ni_hrsp_chk u_nk_ni_hrsp_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .count_i    ({count_q[3], count_q[2], count_q[1], count_q[0]}),
    .pop_i      (pop),
    .reserve_i  (reserve_i),
    .data_ok_i  (data_ok),
    .row_free_i (row_free),
    .alloc_row_i(alloc_row),
    .finish_i   (finish),
    .send_row_i (send_row_q),
    .deficit_i  ({deficit_q[3], deficit_q[2], deficit_q[1], deficit_q[0]}),
    .inj_valid_i(inj_valid_o),
    .inj_grant_i(inj_grant_i),
    .inj_flit_i (inj_flit_o)
);

// ============================================================================
// nk_lane_bind.sv : binds the lane checkers into the design
// ============================================================================

bind nk_lane_rdq nk_lane_rdq_chk u_rdq_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .full_o      (full_o),
    .pop_i       (pop_i),
    .head_valid_o(head_valid_o),
    .req_o       (req_o),
    .gnt_i       (gnt_i),
    .empty_o     (empty_o)
);

bind nk_lane_fifo nk_lane_fifo_chk u_fifo_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .pop_i  (pop_i),
    .full_o (full_o),
    .empty_o(empty_o)
);

bind nk_lane_wrq nk_lane_wrq_chk #(
    .DEPTH(DEPTH),
    .CNT_W(PTR_W + 1)
) u_wrq_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .count_o(count_o),
    .done_o (done_o)
);

bind nk_lane_lsw nk_lane_lsw_chk u_lsw_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .full_o (full_o),
    .empty_o(empty_o),
    .rreq_o (rreq_o),
    .rgnt_i (rgnt_i),
    .wreq_o (wreq_o)
);

bind nk_lane_vrf nk_lane_vrf_chk #(
    .READERS(READERS),
    .WRITERS(WRITERS)
) u_vrf_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rreq_i (rreq_i),
    .raddr_i(raddr_i),
    .rgnt_o (rgnt_o),
    .wreq_i (wreq_i),
    .waddr_i(waddr_i),
    .wgnt_o (wgnt_o)
);

bind nk_lane nk_lane_red_chk u_red_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .red_valid_o(red_valid_o),
    .red_ready_i(red_ready_i),
    .red_data_o (red_data_o)
);

bind nk_lane_array nk_xlane_chk u_xlane_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alu_valid_i       (alu_valid_i),
    .alu_ready_o       (alu_ready_o),
    .alu_uop_i         (alu_uop_i),
    .mac_valid_i       (mac_valid_i),
    .mac_ready_o       (mac_ready_o),
    .mac_uop_i         (mac_uop_i),
    .xl_valid_i        (xl_valid_i),
    .xl_ready_o        (xl_ready_o),
    .xl_uop_i          (xl_uop_i),
    .ls_rd_valid_i     (ls_rd_valid_i),
    .ls_rd_ready_o     (ls_rd_ready_o),
    .ls_rd_addr_i      (ls_rd_addr_i),
    .ls_rd_data_valid_o(ls_rd_data_valid_o),
    .ls_rd_data_ready_i(ls_rd_data_ready_i),
    .ls_rd_data_o      (ls_rd_data_o),
    .ls_wr_valid_i     (ls_wr_valid_i),
    .ls_wr_ready_o     (ls_wr_ready_o),
    .ls_wr_addr_i      (ls_wr_addr_i),
    .ls_wr_data_i      (ls_wr_data_i),
    .ls_wr_be_i        (ls_wr_be_i),
    .lane_xw_valid_o   (xw_valid),
    .lane_xw_ready_i   (xw_ready),
    .lane_xw_addr_o    (xw_addr),
    .lane_xw_data_o    (xw_data)
);

bind nk_lane nk_lane_test_chk #(
    .AWQ_CNT_W(AWQ_CNT_W),
    .MWQ_CNT_W(MWQ_CNT_W)
) u_test_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .busy_i        (tst_busy),
    .sel_test_i    (tst_sel),
    .on_test_i     (tst_on),
    .unit_idle_i   (unit_idle),
    .uop_offered_i (work_pending_i),
    .alu_ready_i   (alu_ready_o),
    .mac_ready_i   (mac_ready_o),
    .idle_i        (idle_o),
    .alu_wq_count_i(alu_wq_count),
    .mac_wq_count_i(mac_wq_count),
    .red_valid_i   (red_valid_o),
    .tst_done_i    (tst_done_o)
);

bind nk_lane_test nk_lane_capture_chk #(
    .LIMIT (NK_LN_CAPTURE_WAIT),
    .WAIT_W(WAIT_W)
) u_capture_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .state_q      (state_q),
    .wait_q       (wait_q),
    .clock_on     (clock_on),
    .captured_sync(captured_sync),
    .sel_test_o   (sel_test_o),
    .unit_idle_i  (unit_idle_i),
    .tst_done_o   (tst_done_o),
    .tst_result_o (tst_result_o)
);

bind nk_xlane_copy nk_xlane_copy_chk u_copy_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .state_q    (state_q),
    .issued_q   (issued_q),
    .written_q  (written_q),
    .xl_done_o  (xl_done_o),
    .copy_done_o(copy_done_o),
    .eng_valid_o(eng_valid_o),
    .eng_ready_i(eng_ready_i)
);

bind nk_xlane_spare nk_xlane_spare_chk u_spare_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .map_req_i   (map_req_i),
    .map_ack_o   (map_ack_o),
    .fence_req_o (fence_req_o),
    .fence_ack_i (fence_ack_i),
    .copy_valid_o(copy_valid_o),
    .copy_ready_i(copy_ready_i),
    .copy_done_i (copy_done_i),
    .lane_idle_i (lane_idle_i),
    .lane_map_o  (lane_map_o)
);

bind nk_xlane_skid nk_xlane_skid_chk #(
    .WIDTH(WIDTH),
    .PASS (PASS)
) u_skid_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .open_i     (open_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .full_o     (full_o)
);

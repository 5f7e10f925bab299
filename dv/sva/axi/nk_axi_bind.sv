// ============================================================================
// nk_axi_bind.sv : bind statements of the AXI master checkers
// ============================================================================

bind nk_axi nk_axi4_chk u_axi4_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   (m_axi_awid_o),
    .awaddr (m_axi_awaddr_o),
    .awlen  (m_axi_awlen_o),
    .awsize (m_axi_awsize_o),
    .awburst(m_axi_awburst_o),
    .awvalid(m_axi_awvalid_o),
    .awready(m_axi_awready_i),
    .wdata  (m_axi_wdata_o),
    .wstrb  (m_axi_wstrb_o),
    .wlast  (m_axi_wlast_o),
    .wvalid (m_axi_wvalid_o),
    .wready (m_axi_wready_i),
    .bid    (m_axi_bid_i),
    .bresp  (m_axi_bresp_i),
    .bvalid (m_axi_bvalid_i),
    .bready (m_axi_bready_o),
    .arid   (m_axi_arid_o),
    .araddr (m_axi_araddr_o),
    .arlen  (m_axi_arlen_o),
    .arsize (m_axi_arsize_o),
    .arburst(m_axi_arburst_o),
    .arvalid(m_axi_arvalid_o),
    .arready(m_axi_arready_i),
    .rid    (m_axi_rid_i),
    .rdata  (m_axi_rdata_i),
    .rresp  (m_axi_rresp_i),
    .rlast  (m_axi_rlast_i),
    .rvalid (m_axi_rvalid_i),
    .rready (m_axi_rready_o)
);

bind nk_axi nk_axi_chk u_axi_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .iss_fire   (iss_fire),
    .iss_axi    (iss_axi),
    .iss_pick   (iss_pick),
    .iss_block  (iss_block),
    .pool_id    (pool_id),
    .pool_avail (pool_avail),
    .quota_ok   (quota_ok),
    .cam_valid  (cam_valid_q),
    .cam_block  (ctx_block),
    .cam_write  (cam_write),
    .id_free    (u_idpool.free_q),
    .err_valid  (err_valid_o),
    .err_ready  (err_ready_i),
    .err_payload({err_kind_o, err_op_o, err_node_o, err_part_o, err_addr_o}),
    .iss_write  (iss_write),
    .ar_ready   (ar_ready),
    .aw_ready   (aw_ready),
    .wq_ready   (wq_ready),
    .queue_push (u_queue.push),
    .queue_full (~u_queue.room),
    .asm_valid  (offer_valid),
    .asm_ready  (offer_take)
);

bind nk_axi_port nk_axi_port_chk u_port_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .out_flit_valid  (out_flit_valid_o),
    .out_flit        (out_flit_o),
    .out_credit_valid(out_credit_valid_i),
    .out_credit_vc   (out_credit_vc_i),
    .rd_req          (rd_req_o),
    .rd_gnt          (rd_gnt_i),
    .rep_valid       (rep_valid_o),
    .rep_ready       (rep_ready_i),
    .rep_id          (free_id_o)
);

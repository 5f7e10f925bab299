// ============================================================================
// nk_part_bind.sv : bind statements of the partition control checkers
// ============================================================================

bind nk_part nk_axil_chk u_axil_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awaddr (s_axil_awaddr_i),
    .awvalid(s_axil_awvalid_i),
    .awready(s_axil_awready_o),
    .wdata  (s_axil_wdata_i),
    .wstrb  (s_axil_wstrb_i),
    .wvalid (s_axil_wvalid_i),
    .wready (s_axil_wready_o),
    .bresp  (s_axil_bresp_o),
    .bvalid (s_axil_bvalid_o),
    .bready (s_axil_bready_i),
    .araddr (s_axil_araddr_i),
    .arvalid(s_axil_arvalid_i),
    .arready(s_axil_arready_o),
    .rdata  (s_axil_rdata_o),
    .rresp  (s_axil_rresp_o),
    .rvalid (s_axil_rvalid_o),
    .rready (s_axil_rready_i)
);

bind nk_part nk_part_chk u_part_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .in_flit_valid   (in_flit_valid_i),
    .in_flit         (in_flit_i),
    .in_credit_valid (in_credit_valid_o),
    .in_credit_vc    (in_credit_vc_o),
    .out_flit_valid  (out_flit_valid_o),
    .out_flit        (out_flit_o),
    .out_credit_valid(out_credit_valid_i),
    .out_credit_vc   (out_credit_vc_i),
    .cfg             (cfg_o),
    .commit_busy     (commit_busy),
    .hold            (hold_o),
    .held            (held_i),
    .icache_inv      (icache_inv_o),
    .lhm_hold        (lhm_hold_o),
    .lhm_held        (lhm_held_i),
    .copy            (u_commit.cm_state_q == 3'd2),
    .err_valid       (err_valid_i),
    .err_ready       (err_ready_o),
    .log_count       (err_count),
    .lhm_valid       (lhm_reg_valid_o),
    .lhm_ready       (lhm_reg_ready_i),
    .lhm_payload     ({lhm_reg_write_o, lhm_reg_addr_o, lhm_reg_wdata_o, lhm_reg_wstrb_o})
);

// ============================================================================
// nk_tb_bind.sv : monitors and backdoor bound into the tile units
// ============================================================================
bind nk_core nk_tb_retire_mon u_retire_mon (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hart_id_i       (hart_id_i),
    .trc_valid_i     (trc_valid_o),
    .trc_pc_i        (trc_pc_o),
    .trc_insn_i      (trc_insn_o),
    .trc_trap_i      (trc_trap_o),
    .trc_intr_i      (trc_intr_o),
    .trc_cause_i     (trc_cause_o),
    .trc_tval_i      (trc_tval_o),
    .trc_rd_we_i     (trc_rd_we_o),
    .trc_rd_i        (trc_rd_o),
    .trc_rd_data_i   (trc_rd_data_o),
    .trc_rd_late_i   (trc_rd_late_o),
    .trc_late_valid_i(trc_late_valid_o),
    .trc_late_rd_i   (trc_late_rd_o),
    .trc_late_data_i (trc_late_data_o)
);

bind nk_smem nk_tb_bank_mon u_bank_mon (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .tile_id_i         (tile_id_i),
    .trc_bank_valid_i  (trc_bank_valid_o),
    .trc_bank_op_i     (trc_bank_op_o),
    .trc_bank_row_i    (trc_bank_row_o),
    .trc_bank_hart_i   (trc_bank_hart_o),
    .trc_bank_is_hart_i(trc_bank_is_hart_o),
    .trc_bank_rdata_i  (trc_bank_rdata_o),
    .trc_bank_wmask_i  (trc_bank_wmask_o),
    .trc_bank_wdata_i  (trc_bank_wdata_o),
    .trc_bank_src_i    (trc_bank_src_o)
);

bind nk_vlsu nk_tb_vlsu_mon u_vlsu_mon (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tile_id_i    (tile_id_i),
    .vlreq_valid_i(vlreq_valid_o),
    .vlreq_ready_i(vlreq_ready_i),
    .vlreq_we_i   (vlreq_we_o),
    .vlreq_addr_i (vlreq_addr_o),
    .vlreq_count_i(vlreq_count_o),
    .vlreq_mask_i (vlreq_mask_o),
    .vlreq_fault_i(vlreq_fault_i),
    .vrreq_valid_i(vrreq_valid_o),
    .vrreq_ready_i(vrreq_ready_i),
    .vrreq_op_i   (vrreq_op_o),
    .vrreq_size_i (vrreq_size_o),
    .vrreq_addr_i (vrreq_addr_o),
    .vrreq_mask_i (vrreq_mask_o),
    .vrreq_fault_i(vrreq_fault_i)
);

bind nk_smem nk_tb_backdoor u_backdoor (
    .clk_i    (clk_i),
    .tile_id_i(tile_id_i)
);

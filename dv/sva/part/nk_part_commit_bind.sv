// ============================================================================
// nk_part_commit_bind.sv : bind of the partition table release checker
// ============================================================================

bind nk_part_commit nk_part_commit_chk u_nk_part_commit_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_o       (cfg_o),
    .busy_o      (busy_o),
    .hold_o      (hold_o),
    .lhm_hold_o  (lhm_hold_o),
    .icache_inv_o(icache_inv_o)
);

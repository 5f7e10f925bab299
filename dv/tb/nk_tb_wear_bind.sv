// ============================================================================
// nk_tb_wear_bind.sv : wear-out model bound into every lane
// ============================================================================
bind nk_lane nk_tb_wear u_wear (
    .clk_i     (clk_i),
    .clk_test_i(clk_test_i),
    .rst_ni    (rst_ni),
    .tile_i    (tile_id_i),
    .slot_i    (slot_i),
    .tst_done_i(tst_done_o)
);

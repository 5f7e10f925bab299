// ============================================================================
// nk_tb_wear_bind.sv : wear-out model bound into every lane array
// ============================================================================
bind nk_lane_array nk_tb_wear u_wear (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tst_valid_i (tst_valid_i),
    .tst_slot_i  (tst_slot_i),
    .tst_cmd_i   (tst_cmd_i),
    .tst_done_i  (tst_done_o),
    .tst_result_i(tst_result_o)
);

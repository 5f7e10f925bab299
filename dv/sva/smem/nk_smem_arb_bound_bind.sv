// ============================================================================
// nk_smem_arb_bound_bind.sv : bind of the bank arbitration bound checker
// ============================================================================

bind nk_smem_arb nk_smem_arb_bound_chk u_nk_smem_arb_bound_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .own_part_i (own_part_i),
    .weight_i   (weight_i),
    .src_valid_i(src_valid_i),
    .src_want_i (src_want_i),
    .src_row_i  (src_row_i),
    .src_cost_i (src_cost_i),
    .src_op_i   (src_op_i),
    .grant_o    (grant_o),
    .cur_q      (cur_q),
    .head_found (head_found),
    .head_wait  (head_wait),
    .rotate     (rotate),
    .next_found (next_found)
);

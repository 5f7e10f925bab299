// ============================================================================
// nk_ep_buf_bind.sv : bind statement of the edge node buffer checker
// ============================================================================

bind nk_ep_buf nk_ep_buf_chk #(
    .KEEP(VNET)
) u_ep_buf_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_flit_valid  (in_flit_valid_i),
    .in_flit        (in_flit_i),
    .in_credit_valid(in_credit_valid_o),
    .in_credit_vc   (in_credit_vc_o),
    .count          (count_o),
    .pop            (pop_i),
    .head           (head_o)
);

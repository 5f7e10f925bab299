// ============================================================================
// nk_rtr_bind.sv : bind statements of the router checkers
// ============================================================================

bind nk_rtr nk_rtr_chk u_nk_rtr_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .rtr_in_valid_i        (rtr_in_valid_i),
    .rtr_in_flit_i         (rtr_in_flit_i),
    .rtr_in_credit_valid_o (rtr_in_credit_valid_o),
    .rtr_in_credit_vc_o    (rtr_in_credit_vc_o),
    .rtr_out_valid_o       (rtr_out_valid_o),
    .rtr_out_flit_o        (rtr_out_flit_o),
    .rtr_out_credit_valid_i(rtr_out_credit_valid_i),
    .rtr_out_credit_vc_i   (rtr_out_credit_vc_i),
    .move_i                (rt_move),
    .move_src_i            (rt_move_src),
    .move_vc_i             (rt_move_vc),
    .move_last_i           (rt_move_last)
);

bind nk_rtr_input nk_rtr_input_chk u_nk_rtr_input_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (in_valid_i),
    .in_write     (in_write),
    .in_vc        (in_vc),
    .head_valid_o (head_valid_o),
    .rd_vc_i      (rd_vc_i),
    .pop_i        (pop_i),
    .va_gnt_i     (va_gnt_i),
    .head_active_o(head_active_o),
    .head_last_o  (head_last_o),
    .head_age_o   (head_age_o)
);

bind nk_rtr_out nk_rtr_out_chk u_nk_rtr_out_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .credit_valid_i(credit_valid_i),
    .credit_vc_i   (credit_vc_i),
    .credit_ok_o   (credit_ok_o),
    .vc_free_o     (vc_free_o),
    .va_set_i      (va_set_i),
    .move_i        (move_i),
    .move_vc_i     (move_vc_i)
);

bind nk_rtr_alloc nk_rtr_alloc_chk u_nk_rtr_alloc_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .head_valid_i (head_valid_i),
    .head_first_i (head_first_i),
    .head_route_i (head_route_i),
    .head_active_i(head_active_i),
    .head_age_i   (head_age_i),
    .credit_ok_i  (credit_ok_i),
    .vc_free_i    (vc_free_i),
    .rd_vc_o      (rd_vc_o),
    .pop_o        (pop_o),
    .pick_valid   (pick_valid),
    .va_gnt_o     (va_gnt_o)
);

bind nk_rtr nk_rtr_order_chk u_nk_rtr_order_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rtr_x_i        (rtr_x_i),
    .rtr_y_i        (rtr_y_i),
    .rtr_in_valid_i (rtr_in_valid_i),
    .rtr_in_flit_i  (rtr_in_flit_i),
    .rtr_out_valid_o(rtr_out_valid_o),
    .rtr_out_flit_o (rtr_out_flit_o),
    .move_i         (rt_move),
    .move_src_i     (rt_move_src),
    .move_vc_i      (rt_move_vc)
);

bind nk_rtr_arb nk_rtr_arb_chk #(
    .N(N)
) u_nk_rtr_arb_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .older_i  (older_i),
    .update_i (update_i),
    .gnt_o    (gnt_o),
    .arb_ptr_q(arb_ptr_q)
);

-f rtl/nk_rtr.f
dv/sva/rtr/nk_rtr_chk.sv
dv/sva/rtr/nk_rtr_input_chk.sv
dv/sva/rtr/nk_rtr_out_chk.sv
dv/sva/rtr/nk_rtr_alloc_chk.sv
dv/sva/rtr/nk_rtr_order_chk.sv
dv/sva/rtr/nk_rtr_arb_chk.sv
dv/sva/rtr/nk_rtr_bind.sv
dv/unit/rtr/nk_rtr_tb_pkg.sv
dv/unit/rtr/nk_rtr_tb_node.sv
dv/unit/rtr/nk_rtr_tb.sv

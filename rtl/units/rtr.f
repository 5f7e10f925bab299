rtl/rtr/nk_rtr.v
rtl/rtr/nk_rtr_age.v
rtl/rtr/nk_rtr_alloc.v
rtl/rtr/nk_rtr_arb.v
rtl/rtr/nk_rtr_input.v
rtl/rtr/nk_rtr_out.v

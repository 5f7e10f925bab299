# ============================================================================
# nk_rtr_alloc.sby : router allocator lemmas behind the wait bounds
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I include nk_rtr_age.v nk_rtr_arb.v nk_rtr_alloc.v nk_rtr_alloc_prove.sv --top nk_rtr_alloc_prove
prep -top nk_rtr_alloc_prove

[files]
rtl/rtr/nk_rtr_age.v
rtl/rtr/nk_rtr_arb.v
rtl/rtr/nk_rtr_alloc.v
dv/unit/rtr/formal/nk_rtr_alloc_prove.sv
include/nk_noc.vh rtl/include/nk_noc.vh

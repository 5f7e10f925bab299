# ============================================================================
# nk_rtr_alloc.sby : router allocator wait bounds and their lemmas
# ============================================================================

[tasks]
inputs5
inputs3

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
inputs5: read_slang -DFORMAL -I include nk_rtr_age.v nk_rtr_arb.v nk_rtr_alloc.v nk_rtr_alloc_prove.sv --top nk_rtr_alloc_prove -G INPUTS=5
inputs3: read_slang -DFORMAL -I include nk_rtr_age.v nk_rtr_arb.v nk_rtr_alloc.v nk_rtr_alloc_prove.sv --top nk_rtr_alloc_prove -G INPUTS=3
prep -top nk_rtr_alloc_prove

[files]
rtl/rtr/nk_rtr_age.v
rtl/rtr/nk_rtr_arb.v
rtl/rtr/nk_rtr_alloc.v
dv/unit/rtr/formal/nk_rtr_alloc_prove.sv
include/nk_noc.vh rtl/include/nk_noc.vh

# ============================================================================
# nk_rtr_arb.sby : router arbiter proofs for four and five requesters
# ============================================================================

[tasks]
inputs4
ports5
shared5

[options]
mode prove

[engines]
abc pdr

[script]
inputs4: read_slang -DFORMAL -I include nk_rtr_age.v nk_rtr_arb.v nk_rtr_arb_prove.sv --top nk_rtr_arb_prove -G N=4
ports5: read_slang -DFORMAL -I include nk_rtr_age.v nk_rtr_arb.v nk_rtr_arb_prove.sv --top nk_rtr_arb_prove -G N=5
shared5: read_slang -DFORMAL -I include nk_rtr_age.v nk_rtr_arb.v nk_rtr_arb_prove.sv --top nk_rtr_arb_prove -G N=5 -G SHARED=1
prep -top nk_rtr_arb_prove

[files]
rtl/rtr/nk_rtr_age.v
rtl/rtr/nk_rtr_arb.v
dv/unit/rtr/formal/nk_rtr_arb_prove.sv
include/nk_noc.vh rtl/include/nk_noc.vh

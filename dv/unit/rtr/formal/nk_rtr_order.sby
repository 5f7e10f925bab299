# ============================================================================
# nk_rtr_order.sby : router ordering, wormhole and routing proofs
# ============================================================================

[tasks]
prove
bounded
reach

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 40
reach: mode cover
reach: depth 40
multiclock on

[engines]
prove: abc pdr
bounded: abc bmc3
reach: smtbmc yices

[script]
read_slang -DFORMAL -I include nk_clk_gate.v nk_rtr_age.v nk_rtr_arb.v nk_rtr_alloc.v nk_rtr_input.v nk_rtr_out.v nk_rtr.v nk_rtr_order_prove.sv --top nk_rtr_order_prove
prep -top nk_rtr_order_prove
flatten
cutpoint w:u_rtr.rt_head_age
splitcells
wreduce
opt_dff
opt_clean
techmap t:$shiftx
setundef -anyseq

[files]
rtl/common/nk_clk_gate.v
rtl/rtr/nk_rtr_age.v
rtl/rtr/nk_rtr_arb.v
rtl/rtr/nk_rtr_alloc.v
rtl/rtr/nk_rtr_input.v
rtl/rtr/nk_rtr_out.v
rtl/rtr/nk_rtr.v
dv/unit/rtr/formal/nk_rtr_order_prove.sv
include/nk_noc.vh rtl/include/nk_noc.vh

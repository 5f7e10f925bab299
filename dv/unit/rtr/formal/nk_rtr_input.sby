# ============================================================================
# nk_rtr_input.sby : router input port order, route and age proofs
# ============================================================================

[tasks]
prove
reach

[options]
# The induction closes over two steps (one clock cycle), so depth 4 gives
# the same unbounded proof as a deeper run.
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 40
multiclock on

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang -DFORMAL -I include nk_clk_gate.v nk_rtr_input.v nk_rtr_input_prove.sv --top nk_rtr_input_prove
prep -top nk_rtr_input_prove
flatten
splitcells
wreduce
opt_clean
techmap t:$shiftx
setundef -anyseq

[files]
rtl/common/nk_clk_gate.v
rtl/rtr/nk_rtr_input.v
dv/unit/rtr/formal/nk_rtr_input_prove.sv
include/nk_noc.vh rtl/include/nk_noc.vh

# ============================================================================
# nk_smem_arb.sby : bank arbiter turn proofs and starvation traces
# ============================================================================

[tasks]
turns
turn_length
first_source
lasso_withdraw
lasso_zero_cost
lasso_reach

[options]
turns: mode prove
turn_length: mode prove
first_source: mode prove
lasso_withdraw: mode bmc
lasso_withdraw: depth 12
lasso_zero_cost: mode bmc
lasso_zero_cost: depth 12
lasso_reach: mode cover
lasso_reach: depth 12

[engines]
turns: abc pdr
turn_length: abc pdr
first_source: abc pdr
lasso_withdraw: abc bmc3
lasso_zero_cost: abc bmc3
lasso_reach: smtbmc yices

[script]
turns: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=0 -G ZERO_COST=1
turn_length: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=1 -G ZERO_COST=1
first_source: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=3 -G ZERO_COST=1
lasso_withdraw: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=2 -G LOCAL_HOLD=1
lasso_zero_cost: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=2 -G STABLE=1 -G ZERO_COST=1 -G LOCAL_HOLD=1
lasso_reach: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=2 -G STABLE=1 -G LOCAL_HOLD=1 -G REACH=1
prep -top nk_smem_arb_prove
flatten
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/smem/nk_smem_arb.v
dv/unit/smem/formal/nk_smem_arb_prove.sv
include/nk_addr.vh rtl/include/nk_addr.vh
include/nk_mem.vh rtl/include/nk_mem.vh
include/nk_cfg.vh rtl/include/nk_cfg.vh

# ============================================================================
# nk_smem_arb.sby : bank arbiter wait bound, AMO rule and starvation traces
# ============================================================================

[tasks]
turns
bound_grants
bound_turn
bound_wait
bound_reach
amo
lasso_withdraw
lasso_zero_cost
lasso_reach

[options]
turns: mode prove
bound_grants: mode prove
bound_grants: depth 1
bound_turn: mode prove
bound_turn: depth 1
bound_wait: mode prove
bound_wait: depth 1
bound_reach: mode cover
bound_reach: depth 12
amo: mode prove
lasso_withdraw: mode bmc
lasso_withdraw: depth 12
lasso_zero_cost: mode bmc
lasso_zero_cost: depth 12
lasso_reach: mode cover
lasso_reach: depth 12

[engines]
turns: abc pdr
bound_grants: smtbmc bitwuzla
bound_turn: smtbmc bitwuzla
bound_wait: smtbmc bitwuzla
bound_reach: smtbmc bitwuzla
amo: abc pdr
lasso_withdraw: abc bmc3
lasso_zero_cost: abc bmc3
lasso_reach: smtbmc yices

[script]
turns: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=0 -G ZERO_COST=1
bound_grants: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=1 -G ZERO_COST=1 -G PART=0
bound_turn: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=1 -G ZERO_COST=1 -G PART=1
bound_wait: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=1 -G ZERO_COST=1 -G PART=2
bound_reach: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=1 -G ZERO_COST=1 -G PART=2 -G REACH=1
amo: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=3 -G ZERO_COST=1
lasso_withdraw: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=2 -G LOCAL_HOLD=1
lasso_zero_cost: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=2 -G STABLE=1 -G ZERO_COST=1 -G LOCAL_HOLD=1
lasso_reach: read_slang -DFORMAL -I include nk_smem_arb.v nk_smem_arb_prove.sv --top nk_smem_arb_prove -G CHECK=2 -G STABLE=1 -G LOCAL_HOLD=1 -G REACH=1
prep -top nk_smem_arb_prove
flatten
turns: cutpoint w:u_arb.credit_left
bound_wait: cutpoint w:u_arb.rotate w:grant
bound_reach: cutpoint w:u_arb.rotate w:grant
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/smem/nk_smem_arb.v
dv/unit/smem/formal/nk_smem_arb_prove.sv
include/nk_addr.vh rtl/include/nk_addr.vh
include/nk_mem.vh rtl/include/nk_mem.vh
include/nk_cfg.vh rtl/include/nk_cfg.vh

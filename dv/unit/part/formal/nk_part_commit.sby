# ============================================================================
# nk_part_commit.sby : partition table commit proofs
# ============================================================================

[tasks]
prove
reach

[options]
# The induction closes over four steps, so depth 5 gives the same unbounded
# proof as a deeper run and keeps the base case short.
prove: mode prove
prove: depth 5
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I include nk_part_commit.v nk_part_commit_prove.sv --top nk_part_commit_prove
prep -top nk_part_commit_prove
flatten
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/part/nk_part_commit.v
dv/unit/part/formal/nk_part_commit_prove.sv
include/nk_addr.vh rtl/include/nk_addr.vh
include/nk_cfg.vh rtl/include/nk_cfg.vh

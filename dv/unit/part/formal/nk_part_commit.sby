# ============================================================================
# nk_part_commit.sby : partition table commit proofs
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 12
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

# ============================================================================
# elab.tcl : elaboration check of one shipped build
# ============================================================================

set top $::env(NK_TOP)

# The cluster is checked with its tiles as black boxes, because every tile
# is the same module and is checked on its own as nk_tile.
set boxes ""
if {$top eq "nk_cluster"} {
  set boxes "--blackboxed-module nk_tile"
}

# ---------------------------------------------------------------- read
yosys read_slang -f rtl/sim.f -f rtl/$top.f --top $top {*}$boxes
yosys hierarchy -top $top
yosys proc
yosys opt_clean

# ---------------------------------------------------------------- checks
# check -assert fails on undriven or multiply driven nets and logic loops.
yosys check -assert

# The clock gate latch is the only latch the design intends.
yosys select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u a:src=*nk_clk_gate.v* %d

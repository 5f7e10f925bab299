# ============================================================================
# nk.sdc : timing constraints of every Nootka-MC block
# ============================================================================

# ---------------------------------------------------------------- clocks
# ASAP7 libraries are in picoseconds.
set clk_period   2500

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# clk_test_i is timed at the nominal step, the same period as clk_i. The
# faster steps exist to make worn paths fail and are not signed off.
if {[llength [get_ports -quiet clk_test_i]] > 0} {
  create_clock -name clk_test_i -period $clk_period [get_ports clk_test_i]

  # Both clocks reach the lane units through nk_clk_sel, so check_setup
  # reports their flip-flops as having two clocks. No data is timed between
  # the clocks because the lane's operands are held still while it runs on
  # clk_test_i and its result is read only after it is back on clk_i. The
  # selector's own handoff passes through nk_sync in each domain.
  set_clock_groups -asynchronous -group [get_clocks clk_i] -group [get_clocks clk_test_i]
}

# ---------------------------------------------------------------- ports
# Port budgets live in nk_ports.sdc. The flow resynthesizes every block when
# this file changes, so values that follow the budgets are kept out of it.
if {[info exists ::env(NK_SYN_DIR)]} {
  source [file join $::env(NK_SYN_DIR) nk_ports.sdc]
} else {
  source [file join [file dirname [info script]] nk_ports.sdc]
}

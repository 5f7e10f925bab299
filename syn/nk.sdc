# ============================================================================
# nk.sdc : timing constraints of every Nootka-MC block
# ============================================================================

# ---------------------------------------------------------------- clocks
# ASAP7 libraries are in picoseconds.
set clk_period   2500
set io_fraction  0.30
set io_max_delay [expr {$clk_period * $io_fraction}]

# A neighbouring block can launch an input from a flip-flop right behind the
# port with no logic between. Its clock-to-output time is left out, so the
# minimum input delay is zero.
set io_min_input_delay 0

# A neighbouring flip-flop can also capture an output with no logic between.
# ASAP7 flip-flops need their data held up to 19.4 ps after the edge
# (DFFHQNx2 at the slow corner), so an output must not change within 20 ps.
set io_min_output_delay -20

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
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -max $io_max_delay $data_inputs
set_input_delay  -clock clk_i -min $io_min_input_delay $data_inputs
set_output_delay -clock clk_i -max $io_max_delay [all_outputs]
set_output_delay -clock clk_i -min $io_min_output_delay [all_outputs]

# ---------------------------------------------------------------- reset
# At the cluster rst_ni is asynchronous and reaches only the clear pins of
# nk_rst_sync, so it is not timed. Inside the cluster every unit's rst_ni is
# the synchronizer output and is timed like any other input.
if {[current_design] eq "nk_cluster"} {
  set_false_path -from [get_ports rst_ni]
}

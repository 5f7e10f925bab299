# ============================================================================
# nk_ports.sdc : port budgets, loads and reset of every block
# ============================================================================

# ---------------------------------------------------------------- budgets
# A port that leaves the cluster keeps 30% of the period outside (interface
# Section 2.2). A net between two blocks is shared so that the driving and the
# receiving block's parts add up to the period, half each unless the budget
# table measured on the tile gives the split (NK_BUDGET).
set io_top_delay        [expr {$clk_period * 0.30}]
set io_share            [expr {$clk_period * 0.50}]

# A neighbouring block can launch an input from a flip-flop right behind the
# port with no logic between. The fastest ASAP7 flip-flop switches 22.5 ps
# after its clock (DFFASRHQNx1, fast corner), so 20 ps is left to it.
set io_min_input_delay  20

# A neighbouring flip-flop can also capture an output with no logic between.
# ASAP7 flip-flops need their data held up to 19.4 ps after the edge
# (DFFHQNx2 at the slow corner), so an output must not change within 20 ps.
set io_min_output_delay -20

# Every output drives about 50 um of wire and four BUFx2 inputs (fF).
set io_load             10
set io_driver           BUFx2_ASAP7_75t_R

set design    [current_design]
set top_names {m_axi_* s_axil_* clk_step_* temp_* irq_o}

# ---------------------------------------------------------------- ports
proc nk_top_port {design port} {
  global top_names
  if {$design eq "nk_cluster"} {
    return 1
  }
  if {$design ni {nk_axi nk_part nk_lhm}} {
    return 0
  }
  set name [get_name $port]
  foreach pattern $top_names {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

# Port delays count from the clock at one of the block's own flip-flops, not
# at its clock port. The neighbouring blocks hang on the same balanced tree,
# so after clock tree synthesis their flip-flops see about this block's
# insertion delay (390 to 480 ps in nk_rtr at the slow corner). Counted from
# the port, every input would need that much hold padding, which stopped the
# first nk_rtr and nk_ni layouts at the resizer's buffer limit. Before clock
# tree synthesis the reference pin is ideal and nothing changes.
set data_inputs  [all_inputs -no_clocks]
set io_reference [lindex [all_registers -clock clk_i -clock_pins] 0]
set io_anchor    [expr {$io_reference eq "" ? {} : [list -reference_pin $io_reference]}]

foreach port $data_inputs {
  set delay [expr {[nk_top_port $design $port] ? $io_top_delay : $io_share}]
  set_input_delay -clock clk_i -max $delay {*}$io_anchor $port
  set_input_delay -clock clk_i -min $io_min_input_delay {*}$io_anchor $port
}
foreach port [all_outputs] {
  set delay [expr {[nk_top_port $design $port] ? $io_top_delay : $io_share}]
  set_output_delay -clock clk_i -max $delay {*}$io_anchor $port
  set_output_delay -clock clk_i -min $io_min_output_delay {*}$io_anchor $port
}

# rst_ni reaches every flip-flop of a block and is buffered only in layout,
# so before placement it keeps an ideal driver.
set driven_inputs {}
foreach port $data_inputs {
  if {[get_name $port] ne "rst_ni"} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell $io_driver -pin Y $driven_inputs
set_load $io_load [all_outputs]

# ---------------------------------------------------------------- measured budgets
# The table holds, per block and port bit, the maximum input or output delay
# that the tile's own timing leaves to the neighbours (syn/sta_synth.tcl). A
# port bit that it does not list keeps the even split.
if {[info exists ::env(NK_BUDGET)] && $::env(NK_BUDGET) ne ""} {
  if {![file exists $::env(NK_BUDGET)]} {
    error "nk_ports.sdc: budget table $::env(NK_BUDGET) not found"
  }
  set nk_budget {}
  source $::env(NK_BUDGET)
  if {[dict exists $nk_budget $design]} {
    foreach {kind bit delay} [dict get $nk_budget $design] {
      set port [get_ports -quiet $bit]
      if {[llength $port] != 1} {
        error "nk_ports.sdc: budget port $bit not found on $design"
      }
      if {$kind eq "in"} {
        set_input_delay -clock clk_i -max $delay {*}$io_anchor $port
      } else {
        set_output_delay -clock clk_i -max $delay {*}$io_anchor $port
      }
    }
  }
}

# ---------------------------------------------------------------- reset
# At the cluster rst_ni is asynchronous and reaches only the clear pins of
# nk_rst_sync, so it is not timed. Inside the cluster every block's rst_ni is
# the synchronizer output and takes its budget like any other input.
#
# Before placement the synchronizer output reaches every reset pin of the
# cluster through one unbuffered net of about 216 pF, which its INVx3 driver
# takes 459 ns to charge at the slow corner. Each block times the release
# from its own rst_ni port with the port's budget, and the net between is
# not timed by any run, so the cluster cuts it at the blocks' rst_ni pins.
if {$design eq "nk_cluster"} {
  set_false_path -from [get_ports rst_ni]
  set block_resets [get_pins -quiet */rst_ni]
  if {[llength $block_resets] == 0} {
    error "nk_ports.sdc: no rst_ni pin of a block in nk_cluster"
  }
  set_false_path -through $block_resets
}

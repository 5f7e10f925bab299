# ============================================================================
# sta_links.tcl : links between black boxes and their port budgets
# ============================================================================

# ---------------------------------------------------------------- links between blocks
# Worst setup slack at the slow corner from every black box into every other
# one, and between the black boxes and the ports of this netlist. A path may
# end at a model's input pin or run on through it, and OpenSTA matches only
# the second with -through, so both are asked for.
proc worst_of {first second} {
  if {$first eq "none"} {
    return $second
  }
  if {$second eq "none" || $first <= $second} {
    return $first
  }
  return $second
}

proc pin_list {box kind} {
  global box_pins
  set pins {}
  if {[dict exists $box_pins [list $box $kind]]} {
    foreach item [dict get $box_pins [list $box $kind]] {
      lappend pins [lindex $item 0]
    }
  }
  return $pins
}

# Worst slack of the paths that end at one of the pins or pass through them.
# A hierarchical pin of a linked netlist is never an endpoint.
proc worst_into {to_pins args} {
  set leaf_pins {}
  foreach pin $to_pins {
    if {![get_property $pin is_hierarchical]} {
      lappend leaf_pins $pin
    }
  }
  set slack [worst_path {*}$args -through $to_pins]
  if {[llength $leaf_pins] > 0} {
    set slack [worst_of $slack [worst_path {*}$args -to $leaf_pins]]
  }
  return $slack
}
set port_in {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend port_in $port
  }
}
set box_names [lsort -unique [lmap key [dict keys $box_pins] {lindex $key 0}]]
foreach from $box_names {
  set from_pins [pin_list $from out]
  if {[llength $from_pins] == 0} {
    continue
  }
  foreach to $box_names {
    set to_pins [pin_list $to in]
    if {[llength $to_pins] > 0} {
      set slack [worst_into $to_pins -through $from_pins]
      if {$slack ne "none"} {
        puts $sum "link $from to $to worst_setup_ps $slack"
      }
    }
  }
  set slack [worst_path -through $from_pins -to [all_outputs]]
  if {$slack ne "none"} {
    puts $sum "link $from to ports worst_setup_ps $slack"
  }
}
foreach to $box_names {
  set to_pins [pin_list $to in]
  if {[llength $to_pins] > 0 && [llength $port_in] > 0} {
    set slack [worst_into $to_pins -from $port_in]
    if {$slack ne "none"} {
      puts $sum "link ports to $to worst_setup_ps $slack"
    }
  }
}

# ---------------------------------------------------------------- port budgets
# With NK_BUDGET_OUT set, the boundary of every black box is placed midway
# between the latest arrival and the earliest required time at each of its
# pins at the slow corner. A net's driver then keeps its own delay and half of
# the slack, its receivers the rest, and the two sides of every net add up to
# at most the period. Each block's delay is the largest over its instances.
proc pin_window {pin} {
  set arrival  -1e30
  set required 1e30
  foreach edge {rise fall} {
    set time  [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {![string is double -strict $time] || abs($time) > 1e20} {
      continue
    }
    set arrival [expr {max($arrival, $time)}]
    if {[string is double -strict $slack] && abs($slack) < 1e20} {
      set required [expr {min($required, $time + $slack)}]
    }
  }
  if {$arrival < -1e20} {
    return {}
  }
  return [list $arrival $required]
}

# A block linked as a netlist has hierarchical pins, which hold no timing.
# The net inside carries the pin's name. An input is read at its loads there.
# An output takes its arrival at its driver there and its required time at
# its loads outside, so that the driver's loads inside the block, whose clock
# gates are unbuffered here, do not narrow it.
proc leaf_window {pins} {
  set arrival  -1e30
  set required 1e30
  foreach leaf $pins {
    set window [pin_window $leaf]
    if {[llength $window] == 2} {
      set arrival  [expr {max($arrival, [lindex $window 0])}]
      set required [expr {min($required, [lindex $window 1])}]
    }
  }
  return [list $arrival $required]
}

proc boundary_window {pin instance} {
  if {![get_property $pin is_hierarchical]} {
    return [pin_window $pin]
  }
  set direction [get_property $pin direction]
  set inside  {}
  set outside {}
  foreach net [concat [get_nets -quiet [get_full_name $pin]] [get_nets -quiet -of_objects $pin]] {
    foreach leaf [get_pins -quiet -of_objects $net] {
      if {[get_property $leaf is_hierarchical]} {
        continue
      }
      set in_block [expr {[string first "$instance/" [get_full_name $leaf]] == 0}]
      if {$in_block && [get_property $leaf direction] eq $direction} {
        lappend inside $leaf
      } elseif {!$in_block && $direction eq "output" && [get_property $leaf direction] eq "input"} {
        lappend outside $leaf
      }
    }
  }
  lassign [leaf_window $inside] arrival required
  if {[llength $outside] > 0} {
    set required [lindex [leaf_window $outside] 1]
  }
  if {$arrival < -1e20} {
    return {}
  }
  return [list $arrival $required]
}

if {[info exists ::env(NK_BUDGET_OUT)] && $::env(NK_BUDGET_OUT) ne ""} {
  set period [get_property [get_clocks clk_i] period]
  set budget {}
  set budget_pins 0
  foreach box $box_names {
    foreach kind {in out} {
      if {![dict exists $box_pins [list $box $kind]]} {
        continue
      }
      foreach item [dict get $box_pins [list $box $kind]] {
        lassign $item pin port instance
        set window [boundary_window $pin $instance]
        if {[llength $window] == 0} {
          continue
        }
        # An output that nothing in this netlist receives (a trace port)
        # keeps the whole period. An input without a required time is not
        # listed.
        lassign $window arrival required
        if {$required > 1e20} {
          if {$kind eq "in"} {
            continue
          }
          set delay 0.0
        } else {
          set middle [expr {($arrival + $required) / 2.0}]
          set delay  [expr {$kind eq "in" ? $middle : $period - $middle}]
        }
        set key    [list $box $kind $port]
        if {![dict exists $budget $key] || [dict get $budget $key] < $delay} {
          dict set budget $key $delay
        }
        incr budget_pins
      }
    }
  }
  set fh [open $::env(NK_BUDGET_OUT).part w]
  puts $fh "# Port budgets written by syn/sta_synth.tcl from the timing of $design."
  foreach key [lsort [dict keys $budget]] {
    lassign $key box kind port
    puts $fh [format "dict lappend nk_budget %s %s {%s} %.1f" $box $kind $port [dict get $budget $key]]
  }
  close $fh
  file rename -force $::env(NK_BUDGET_OUT).part $::env(NK_BUDGET_OUT)
  puts $sum "budget pins $budget_pins ports [dict size $budget]"
}

# ============================================================================
# sta_synth.tcl : timing and cell summary of a synthesized netlist
# ============================================================================

set unit    $::env(NK_UNIT)
set out     $::env(NK_OUT)
set root    [file normalize [file join [file dirname [info script]] ..]]
set libdir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# ---------------------------------------------------------------- flow settings
# One "NAME: value" line per setting, as the flow printed them.
proc read_flow {path} {
  set flow {}
  set fh [open $path r]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {^([A-Z_]+): (.*)$} $line -> name value]} {
      dict set flow $name [string trim $value]
    }
  }
  close $fh
  foreach name {DESIGN_NAME RESULTS_DIR REPORTS_DIR LOG_DIR ABC_AREA SYNTH_HIERARCHICAL} {
    if {![dict exists $flow $name]} {
      puts "sta_synth: $name missing from $path"
      exit 1
    }
  }
  return $flow
}

proc need_file {path} {
  if {![file exists $path]} {
    puts "sta_synth: missing $path"
    exit 1
  }
  return $path
}

set flow    [read_flow $::env(NK_FLOW)]
set design  [dict get $flow DESIGN_NAME]
set netlist [need_file [dict get $flow RESULTS_DIR]/1_2_yosys.v]
set stat    [need_file [dict get $flow REPORTS_DIR]/synth_stat.txt]

# ---------------------------------------------------------------- cell statistics
# Reads a Yosys stat report into module -> {cells flops macros children},
# where the counts are the module's own and children lists each submodule
# and black box instance.
proc read_stat {path} {
  global boxes
  set modules {}
  set module ""
  set fh [open $path r]
  set text [read $fh]
  close $fh
  foreach line [split $text "\n"] {
    if {[regexp {^=== (.+) ===$} $line -> name]} {
      if {$name eq "design hierarchy"} {
        break
      }
      set module $name
      set in_submodules 0
      dict set modules $module [dict create cells 0 flops 0 macros 0 children {}]
      continue
    }
    if {$module eq ""} {
      continue
    }
    if {[regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count]} {
      dict set modules $module cells $count
    } elseif {[regexp {^\s+\d+\s+\S+\s+submodules$} $line]} {
      set in_submodules 1
    } elseif {$in_submodules && [regexp {^\s+(\d+)\s+-\s+(\S+)$} $line -> count child]} {
      for {set index 0} {$index < $count} {incr index} {
        dict with modules $module {
          lappend children $child
        }
      }
    } elseif {[regexp {^\s+(\d+)\s+\S+\s+(\S*DFF\S*)$} $line -> count cell]} {
      dict with modules $module {
        incr flops $count
      }
    } elseif {[regexp {^\s+(\d+)\s+\S+\s+(fake\S+)$} $line -> count cell]} {
      dict with modules $module {
        incr macros $count
      }
    } elseif {[regexp {^\s+(\d+)\s+\S+\s+(\S+)$} $line -> count cell] && [dict exists $boxes $cell]} {
      dict with modules $module {
        incr cells -$count
        for {set index 0} {$index < $count} {incr index} {
          lappend children $cell
        }
      }
    }
  }
  return $modules
}

# Appends one row per kept instance below module $name and returns the cells,
# flip-flops and macros under it.
proc table_rows {modules name parent depth rows_var} {
  upvar $rows_var rows
  global boxes
  if {![dict exists $modules $name]} {
    puts "sta_synth: module $name has no statistics"
    exit 1
  }

  # Slang names a module after its type and its instance path.
  set type $name
  set path $name
  regexp {^([^$]+)\$(.+)$} $name -> type path
  set label $path
  if {$parent ne "" && [string first "$parent." $path] == 0} {
    set label [string range $path [expr {[string length $parent] + 1}] end]
  }

  set row [llength $rows]
  lappend rows {}
  set cells  [dict get $modules $name cells]
  set flops  [dict get $modules $name flops]
  set macros [dict get $modules $name macros]
  set box_rows {}
  foreach child [lsort -dictionary [dict get $modules $name children]] {
    if {[dict exists $boxes $child]} {
      dict incr box_rows $child
      continue
    }
    lassign [table_rows $modules $child $path [expr {$depth + 1}] rows] \
      child_cells child_flops child_macros
    incr cells  $child_cells
    incr flops  $child_flops
    incr macros $child_macros
  }

  # A black box stands for the netlists its count was taken from.
  dict for {box count} $box_rows {
    lassign [dict get $boxes $box] box_cells box_flops box_macros
    incr cells  [expr {$count * $box_cells}]
    incr flops  [expr {$count * $box_flops}]
    incr macros [expr {$count * $box_macros}]
    lappend rows [list "[string repeat {  } [expr {$depth + 1}]]$box x$count" $box \
      [expr {$count * $box_cells}] [expr {$count * $box_flops}] [expr {$count * $box_macros}]]
  }
  # A wrapper around one macro is counted in its parent without a row.
  if {$cells > 1 || $depth == 0} {
    lset rows $row [list "[string repeat {  } $depth]$label" $type $cells $flops $macros]
  } else {
    set rows [lreplace $rows $row end]
  }
  return [list $cells $flops $macros]
}

proc stat_area {path} {
  set area "?"
  set fh [open $path r]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {Chip area for (module|top module) .*:\s+([\d.]+)} $line -> kind value]} {
      set area $value
    }
  }
  close $fh
  return $area
}

# A block kept as a black box is counted from the count file that its own run
# wrote, one "count DESIGN cells N flip_flops N macros N area_um2 N" line.
set boxes {}
if {[info exists ::env(NK_BOXES)]} {
  foreach path $::env(NK_BOXES) {
    set fh [open [need_file $path] r]
    set line [string trim [read $fh]]
    close $fh
    if {![regexp {^count (\S+) cells (\d+) flip_flops (\d+) macros (\d+) area_um2 ([\d.]+)$} \
            $line -> box box_cells box_flops box_macros area]} {
      puts "sta_synth: unreadable count in $path"
      exit 1
    }
    dict set boxes $box [list $box_cells $box_flops $box_macros $area]
  }
}

set rows {}
set design_stat [read_stat $stat]
lassign [table_rows $design_stat $design "" 0 rows] cells flops macros
set area [stat_area $stat]
if {$area eq "?"} {
  puts "sta_synth: no chip area in $stat"
  exit 1
}

# Black box areas are not in the stat report of this netlist.
proc box_count {modules name} {
  set found {}
  foreach child [dict get $modules $name children] {
    if {[dict exists $modules $child]} {
      foreach {box count} [box_count $modules $child] {
        dict incr found $box $count
      }
    } else {
      dict incr found $child
    }
  }
  return $found
}
foreach {box count} [box_count $design_stat $design] {
  if {[dict exists $boxes $box]} {
    set area [expr {$area + $count * [lindex [dict get $boxes $box] 3]}]
  }
}

# A flat unit takes its table from the hierarchical run beside it.
set table_flow $flow
set table_note "from this netlist"
if {![dict get $flow SYNTH_HIERARCHICAL] && [info exists ::env(NK_MODULES)]} {
  set table_flow [read_flow [need_file $::env(NK_MODULES)]]
  set rows {}
  set table_stat [need_file [dict get $table_flow REPORTS_DIR]/synth_stat.txt]
  lassign [table_rows [read_stat $table_stat] $design "" 0 rows] table_cells table_flops table_macros
  set table_note "from a hierarchical run of the same sources ($table_cells cells)"
}
if {[dict get $table_flow SYNTH_HIERARCHICAL]} {
  set table_note [format "%s, modules under %s NAND2 equivalents counted in their parent" \
    $table_note [dict get $table_flow SYNTH_MINIMUM_KEEP_SIZE]]
} else {
  set table_note "from this flat netlist, which lists only its black boxes"
}

# ---------------------------------------------------------------- options
# A unit is timed for setup at the slow corner. A block of the tile or the
# cluster adds the fast corner, reads its black boxes as extracted models
# (NK_MODELS) or as their own netlists (NK_LINKED). A model run (NK_MODEL)
# writes the block's model instead of its reports. Hold is part of the
# verdict of the cluster only.
proc option {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}
set corners     [option NK_CORNERS WC]
set models      [option NK_MODELS ""]
set linked      [option NK_LINKED ""]
set write_model [option NK_MODEL 0]
set check_hold  [option NK_HOLD 0]

# Search threads. write_timing_model runs one search per input bit, so it
# gains most.
sta::set_thread_count [option NK_THREADS 1]

# ---------------------------------------------------------------- libraries

set corner_libs {
  WC {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
      OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
      SIMPLE_RVT_SS_nldm_211120.lib.gz}
  BC {AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz
      OA_RVT_FF_nldm_211120.lib.gz SEQ_RVT_FF_nldm_220123.lib
      SIMPLE_RVT_FF_nldm_211120.lib.gz}
}

define_corners {*}$corners
foreach corner $corners {
  foreach lib [dict get $corner_libs $corner] {
    read_liberty -corner $corner $libdir/asap7sc7p5t_$lib
  }
  foreach lib [glob -nocomplain $libdir/fakeram*.lib $libdir/fakeregfile*.lib] {
    read_liberty -corner $corner $lib
  }
  foreach model $models {
    read_liberty -corner $corner [need_file ${model}_$corner.lib]
  }
}

# ---------------------------------------------------------------- design
foreach path $linked {
  read_verilog [need_file [dict get [read_flow [need_file $path]] RESULTS_DIR]/1_2_yosys.v]
}
read_verilog $netlist
link_design $design

# A black box without a model or a netlist would go untimed.
set unresolved {}
foreach instance [get_cells -hierarchical -quiet *] {
  if {![get_property $instance is_hierarchical] && [get_property $instance liberty_cell] in {"" NULL}} {
    lappend unresolved "[get_full_name $instance] ([get_property $instance ref_name])"
  }
}
if {[llength $unresolved] > 0} {
  puts "sta_synth: no model or netlist for [join [lrange $unresolved 0 9] {, }]"
  exit 1
}
read_sdc $root/syn/nk.sdc

# Resets are unbuffered until placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# ---------------------------------------------------------------- model
# A model run writes the model of each corner in NK_CORNERS and nothing
# else, so that make runs the corners side by side. The model holds the
# block's own port timing with ideal clocks. Port delays of the SDC are not
# part of it, because the parent supplies the neighbours.
#
# write_timing_model also writes the delay of the unbuffered clock net as
# min_clock_tree_path and max_clock_tree_path arcs, although the other arcs
# were found with an ideal clock and hold none of it. A parent with an ideal
# clock subtracts that delay from every arc of the model (nk_ni's clk_i to
# tprsp_id_o[0] arc of 287 ps was timed as -1,559 ps), so the two arcs are
# removed from the written library. Every run then keeps its clocks ideal,
# and the gated clocks of a linked netlist add no insertion before clock
# tree synthesis.
proc strip_clock_tree {path} {
  set fh [open $path r]
  set lines [split [read $fh] "\n"]
  close $fh
  set kept {}
  set group {}
  set depth 0
  set removed 0
  foreach line $lines {
    if {$depth == 0 && [regexp {^\s*timing\(\)\s*\{\s*$} $line]} {
      set group [list $line]
      set depth 1
      continue
    }
    if {$depth == 0} {
      lappend kept $line
      continue
    }
    lappend group $line
    incr depth [regexp -all {\{} $line]
    incr depth -[regexp -all {\}} $line]
    if {$depth == 0} {
      if {[regexp {timing_type\s*:\s*(min|max)_clock_tree_path} [join $group "\n"]]} {
        incr removed
      } else {
        lappend kept {*}$group
      }
    }
  }
  if {$depth != 0} {
    puts "sta_synth: unbalanced timing group in $path"
    exit 1
  }
  set fh [open $path w]
  puts -nonewline $fh [join $kept "\n"]
  close $fh
  return $removed
}

if {$write_model} {
  foreach corner $corners {
    set start [clock seconds]
    write_timing_model -scene $corner -library_name ${design}_$corner -cell_name $design \
      $out/${design}_$corner.lib.part
    set removed [strip_clock_tree $out/${design}_$corner.lib.part]
    file rename -force $out/${design}_$corner.lib.part $out/${design}_$corner.lib
    puts [format "model %s %s written in %d s, %d clock tree arcs removed" \
      $design $corner [expr {[clock seconds] - $start}] $removed]
  }
  exit 0
}

# ---------------------------------------------------------------- reports
set full [open $out/timing.rpt w]
puts $full "Setup at the slow corner (SS, 0.63 V, 100 C), before placement"
close $full
report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $out/timing.rpt
if {"BC" in $corners} {
  set full [open $out/timing.rpt a]
  puts $full "Hold at the fast corner (FF, 0.77 V, 0 C), before placement"
  close $full
  report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 >> $out/timing.rpt
}
report_checks -unconstrained -path_delay max -group_path_count 1 \
  -format end >> $out/timing.rpt
check_setup -verbose >> $out/timing.rpt

# ---------------------------------------------------------------- summary
set worst [sta::worst_slack -corner WC -max]
set tns   [sta::total_negative_slack -corner WC -max]

# Unconstrained endpoints are logic that this report does not time. OpenSTA
# words its count as "There is 1 unconstrained endpoint." or "There are N
# unconstrained endpoints.", and lists each one after it.
proc unconstrained_count {} {
  set errors [sta::check_timing_cmd 0 0 0 0 1 0 0]
  if {[llength $errors] == 0} {
    return 0
  }
  set message [lindex $errors 0 0]
  if {[llength $errors] != 1 ||
      ![regexp {There (is|are) (\d+) unconstrained endpoints?\.} $message -> verb count] ||
      $count != [llength [lrange [lindex $errors 0] 1 end]]} {
    puts "sta_synth: unparsed unconstrained endpoint check: $errors"
    exit 1
  }
  return $count
}
set unconstrained [unconstrained_count]

set fh [open $out/timing.rpt r]
set text [read $fh]
close $fh

set sum [open $out/summary.txt w]
puts $sum [format "summary %s cells %s area_um2 %.1f wns_ps %.1f tns_ps %.1f unconstrained %d" \
  $unit $cells $area $worst $tns $unconstrained]
puts $sum [format "netlist %s mapping %s flip_flops %d macros %d" \
  [expr {[dict get $flow SYNTH_HIERARCHICAL] ? "hierarchical" : "flat"}] \
  [expr {[dict get $flow ABC_AREA] ? "area" : "speed"}] $flops $macros]
if {[option NK_BUDGET ""] ne ""} {
  set nk_budget {}
  source $::env(NK_BUDGET)
  set listed 0
  if {[dict exists $nk_budget $design]} {
    set listed [expr {[llength [dict get $nk_budget $design]] / 3}]
  }
  puts $sum "budget table $::env(NK_BUDGET) port_bits $listed, even split elsewhere"
} else {
  puts $sum "budget even split"
}
foreach {box count} [box_count $design_stat $design] {
  if {[dict exists $boxes $box]} {
    set kind [expr {[lsearch -glob $models "*/$box"] >= 0 ? "timing model" : "netlist"}]
    puts $sum [format "block %s instances %d %s cells %d flip_flops %d macros %d" \
      $box $count [string map {" " _} $kind] {*}[lrange [dict get $boxes $box] 0 2]]
  }
}

# Setup and hold per corner, with hold only where it is part of the verdict.
set failed [expr {$worst < 0 || $unconstrained > 0 || $cells == 0}]
foreach corner $corners {
  set setup [sta::worst_slack -corner $corner -max]
  if {"BC" in $corners} {
    set hold [sta::worst_slack -corner $corner -min]
    puts $sum [format "corner %s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
    if {$setup < 0 || ($check_hold && $hold < 0)} {
      set failed 1
    }
  } else {
    puts $sum [format "corner %s setup_ps %.1f" $corner $setup]
  }
}

# Worst setup slack at the slow corner of the paths that cross each black
# box: into a tile from another tile (the mesh links and the tile-to-tile
# wiring), and through the boundary of every other black box.
proc worst_path {args} {
  set paths [find_timing_paths -path_delay max -scenes WC -group_path_count 1 \
               -endpoint_path_count 1 -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}
set box_pins {}
foreach {box count} [box_count $design_stat $design] {
  if {![dict exists $boxes $box]} {
    continue
  }
  set instances [get_cells -hierarchical -quiet -filter "ref_name == $box"]
  if {[llength $instances] == 0} {
    puts "sta_synth: no instance of $box found"
    exit 1
  }
  set clocks {}
  set data_in {}
  set boundary {}
  foreach instance $instances {
    set name [get_full_name $instance]
    foreach pin [get_pins -quiet $name/*] {
      lappend boundary $pin
      set port [string range [get_full_name $pin] [expr {[string length $name] + 1}] end]
      if {[get_property $pin direction] ne "input"} {
        dict lappend box_pins [list $box out] [list $pin $port $name]
        continue
      }
      if {$port eq "clk_i" || $port eq "clk_test_i"} {
        lappend clocks $pin
      } elseif {$port ne "rst_ni"} {
        lappend data_in $pin
        dict lappend box_pins [list $box in] [list $pin $port $name]
      }
    }
  }
  if {$count > 1} {
    puts $sum "paths $box to $box worst_setup_ps [worst_path -from $clocks -to $data_in]"
  }
  # A path that ends at a model's input pin is not matched by -through.
  set through [worst_path -through $boundary]
  set leaf_in {}
  foreach pin $data_in {
    if {![get_property $pin is_hierarchical]} {
      lappend leaf_in $pin
    }
  }
  if {[llength $leaf_in] > 0} {
    set ending [worst_path -to $leaf_in]
    if {$through eq "none" || ($ending ne "none" && $ending < $through)} {
      set through $ending
    }
  }
  puts $sum "paths through $box worst_setup_ps $through"
}

# Links between the black boxes and the port budget table.
if {[dict size $box_pins] > 0} {
  source [file join $root syn sta_links.tcl]
}

# Five worst setup paths over every path group, read back from the report.
set found {}
foreach line [split $text "\n"] {
  if {[string match "Hold at the fast corner*" $line]} {
    break
  }
  if {[regexp {^Startpoint: (\S+)} $line -> from]} {
    continue
  }
  if {[regexp {^Endpoint: (\S+)} $line -> to]} {
    continue
  }
  if {[regexp {^\s*(-?[\d.]+)\s+slack } $line -> slack]} {
    lappend found [list $slack $from $to]
  }
}
set rank 0
foreach item [lrange [lsort -real -index 0 $found] 0 4] {
  incr rank
  puts $sum [format "path %d slack_ps %s from %s to %s" $rank {*}$item]
}

# Cells and flip-flops under each kept instance.
puts $sum "modules $table_note"
puts $sum [format "%-48s %-20s %9s %11s %7s" instance module cells flip-flops macros]
foreach row $rows {
  puts $sum [format "%-48s %-20s %9d %11d %7d" {*}$row]
}

puts $sum "result $unit [expr {$failed ? "FAIL" : "PASS"}]"
close $sum

# ---------------------------------------------------------------- count
set fh [open $out/summary.txt r]
puts [read $fh]
close $fh

# The count stands for this block wherever it is kept as a black box. It is
# written last, so that it marks a finished run.
set fh [open $out/count.txt w]
puts $fh [format "count %s cells %d flip_flops %d macros %d area_um2 %.1f" \
  $design $cells $flops $macros $area]
close $fh

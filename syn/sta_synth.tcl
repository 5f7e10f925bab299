# ============================================================================
# sta_synth.tcl : slow-corner setup report of a synthesized netlist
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
# Reads a Yosys stat report into module -> {cells flops children}, where the
# counts are the module's own and children lists each submodule instance.
proc read_stat {path} {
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
      dict set modules $module [dict create cells 0 flops 0 children {}]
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
    }
  }
  return $modules
}

# Appends one row per kept instance below module $name and returns the cells
# and flip-flops under it.
proc table_rows {modules name parent depth rows_var} {
  upvar $rows_var rows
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
  set cells [dict get $modules $name cells]
  set flops [dict get $modules $name flops]
  foreach child [lsort -dictionary [dict get $modules $name children]] {
    lassign [table_rows $modules $child $path [expr {$depth + 1}] rows] child_cells child_flops
    incr cells $child_cells
    incr flops $child_flops
  }
  lset rows $row [list "[string repeat {  } $depth]$label" $type $cells $flops]
  return [list $cells $flops]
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

set rows {}
lassign [table_rows [read_stat $stat] $design "" 0 rows] cells flops
set area [stat_area $stat]

# A flat netlist takes its table from the hierarchical run beside it.
set table_flow $flow
set table_note "from this netlist"
if {![dict get $flow SYNTH_HIERARCHICAL]} {
  set table_flow [read_flow [need_file $::env(NK_MODULES)]]
  set rows {}
  set table_stat [need_file [dict get $table_flow REPORTS_DIR]/synth_stat.txt]
  lassign [table_rows [read_stat $table_stat] $design "" 0 rows] table_cells table_flops
  set table_note "from a hierarchical run of the same sources ($table_cells cells)"
}
set keep [dict get $table_flow SYNTH_MINIMUM_KEEP_SIZE]

# ---------------------------------------------------------------- libraries
set slow_libs [list \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

foreach lib $slow_libs {
  read_liberty $libdir/$lib
}
foreach lib [glob -nocomplain $libdir/fakeram*.lib $libdir/fakeregfile*.lib] {
  read_liberty $lib
}

# ---------------------------------------------------------------- design
read_verilog $netlist
link_design $design
read_sdc $root/syn/nk.sdc

# Resets are unbuffered until placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# ---------------------------------------------------------------- reports
set full [open $out/timing.rpt w]
puts $full "Setup at the slow corner (SS, 0.63 V, 100 C), before placement"
close $full
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $out/timing.rpt
report_checks -unconstrained -path_delay max -group_path_count 1 \
  -format end >> $out/timing.rpt
check_setup -verbose >> $out/timing.rpt

# ---------------------------------------------------------------- summary
# Slack from the Tcl interface is in seconds.
set ps    1e12
set worst [expr {[sta::worst_slack_cmd max] * $ps}]
set tns   [expr {[sta::total_negative_slack_cmd max] * $ps}]

# Unconstrained endpoints are logic that this report does not time.
set fh [open $out/timing.rpt r]
set text [read $fh]
close $fh
set unconstrained 0
regexp {There are (\d+) unconstrained endpoints} $text -> unconstrained

set sum [open $out/summary.txt w]
puts $sum [format "summary %s cells %s area_um2 %s wns_ps %.1f tns_ps %.1f unconstrained %d" \
  $unit $cells $area $worst $tns $unconstrained]
puts $sum [format "netlist %s mapping %s flip_flops %d" \
  [expr {[dict get $flow SYNTH_HIERARCHICAL] ? "hierarchical" : "flat"}] \
  [expr {[dict get $flow ABC_AREA] ? "area" : "speed"}] $flops]

# Five worst paths over every path group, read back from the full report.
set found {}
foreach line [split $text "\n"] {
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
puts $sum [format "modules %s, modules under %s NAND2 equivalents counted in their parent" \
  $table_note $keep]
puts $sum [format "%-48s %-20s %9s %11s" instance module cells flip-flops]
foreach row $rows {
  puts $sum [format "%-48s %-20s %9d %11d" {*}$row]
}

set verdict [expr {$worst < 0 || $unconstrained > 0 || $cells == 0 ? "FAIL" : "PASS"}]
puts $sum "result $unit $verdict"
close $sum

set fh [open $out/summary.txt r]
puts [read $fh]
close $fh

# ============================================================================
# pnr_check.tcl : routing and two-corner timing checks of a layout
# ============================================================================

set out     $::env(NK_OUT)
set libdir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set failed  0
set lines   {}

proc note {text} {
  global lines
  lappend lines $text
  puts $text
}

proc need_file {path} {
  if {![file exists $path]} {
    puts "pnr_check: missing $path"
    exit 1
  }
  return $path
}

# ---------------------------------------------------------------- flow folders
# One "NAME: value" line per setting, as the flow printed them.
set flow {}
set fh [open [need_file $::env(NK_FLOW)] r]
foreach line [split [read $fh] "\n"] {
  if {[regexp {^([A-Z_]+): (.*)$} $line -> name value]} {
    dict set flow $name [string trim $value]
  }
}
close $fh
set results [dict get $flow RESULTS_DIR]
set reports [dict get $flow REPORTS_DIR]

# ---------------------------------------------------------------- libraries
set corner_libs {
  WC {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
      OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
      SIMPLE_RVT_SS_nldm_211120.lib.gz}
  BC {AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz
      OA_RVT_FF_nldm_211120.lib.gz SEQ_RVT_FF_nldm_220123.lib
      SIMPLE_RVT_FF_nldm_211120.lib.gz}
}

define_corners WC BC
foreach {corner libs} $corner_libs {
  foreach lib $libs {
    read_liberty -corner $corner $libdir/asap7sc7p5t_$lib
  }
  foreach lib [glob -nocomplain $libdir/fakeram*.lib $libdir/fakeregfile*.lib] {
    read_liberty -corner $corner $lib
  }
}

# ---------------------------------------------------------------- design
read_db   [need_file $results/6_final.odb]
read_sdc  [need_file $results/6_final.sdc]
read_spef [need_file $results/6_final.spef]
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set design [$block getName]

# ---------------------------------------------------------------- cells
set cells 0
set area  0.0
set dbu   [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
note [format "cells %s %d area_um2 %.1f" $design $cells $area]

# ---------------------------------------------------------------- routing
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
note "unrouted_nets $unrouted"
if {$unrouted != 0} {
  set failed 1
}

# The router writes one entry per violation left after its last iteration.
set drc_file [need_file $reports/5_route_drc.rpt]
set fh [open $drc_file r]
set drc [regexp -all -line {^\s*violation type:} [read $fh]]
close $fh
note "route_drc_violations $drc"
if {$drc != 0} {
  set failed 1
}

# ---------------------------------------------------------------- timing
# The worst slacks include recovery and removal at the clear and set pins,
# timed from rst_ni with its port budget. They are also given on their own.
set sta_recovery_removal_checks_enabled 1

foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$min_max]
    note [format "slack %s %s_ps %.1f" $corner $check $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
}

foreach {corner check min_max} {WC recovery max BC removal min} {
  set paths [find_timing_paths -path_delay $min_max -scenes $corner -path_group asynchronous \
               -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    note "slack $corner ${check}_ps none"
    set failed 1
  } else {
    note [format "slack %s %s_ps %.1f" $corner $check [get_property [lindex $paths 0] slack]]
  }
}

# ---------------------------------------------------------------- unconstrained endpoints
# OpenSTA words its count as "There is 1 unconstrained endpoint." or "There
# are N unconstrained endpoints.", and lists each one after it.
proc unconstrained_count {} {
  set errors [sta::check_timing_cmd 0 0 0 0 1 0 0]
  if {[llength $errors] == 0} {
    return 0
  }
  set message [lindex $errors 0 0]
  if {[llength $errors] != 1 ||
      ![regexp {There (is|are) (\d+) unconstrained endpoints?\.} $message -> verb count] ||
      $count != [llength [lrange [lindex $errors 0] 1 end]]} {
    puts "pnr_check: unparsed unconstrained endpoint check: $errors"
    exit 1
  }
  return $count
}
set unconstrained [unconstrained_count]
note "unconstrained_endpoints $unconstrained"
if {$unconstrained != 0} {
  set failed 1
}

report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $out/pnr_timing.rpt
report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 >> $out/pnr_timing.rpt
report_check_types -max_slew -max_capacitance -violators >> $out/pnr_timing.rpt
check_setup -verbose >> $out/pnr_timing.rpt

# ---------------------------------------------------------------- verdict
set fh [open $out/pnr_summary.txt w]
foreach text $lines {
  puts $fh $text
}
puts $fh "pnr $design [expr {$failed ? {FAIL} : {PASS}}]"
close $fh
puts "pnr $design [expr {$failed ? {FAIL} : {PASS}}]"

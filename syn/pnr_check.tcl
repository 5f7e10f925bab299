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
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$min_max]
    note [format "slack %s %s_ps %.1f" $corner $check $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
}

report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $out/pnr_timing.rpt
report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 >> $out/pnr_timing.rpt
report_check_types -max_slew -max_capacitance -violators >> $out/pnr_timing.rpt

# ---------------------------------------------------------------- verdict
set fh [open $out/pnr_summary.txt w]
foreach text $lines {
  puts $fh $text
}
puts $fh "pnr $design [expr {$failed ? {FAIL} : {PASS}}]"
close $fh
puts "pnr $design [expr {$failed ? {FAIL} : {PASS}}]"

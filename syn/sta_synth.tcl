# ============================================================================
# sta_synth.tcl : slow-corner setup report of a synthesized netlist
# ============================================================================

set unit    $::env(NK_UNIT)
set netlist $::env(NK_NETLIST)
set stat    $::env(NK_STAT)
set out     $::env(NK_OUT)
set root    [file normalize [file join [file dirname [info script]] ..]]
set libdir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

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
link_design nk_$unit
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
set cells "?"
set area  "?"
set fh [open $stat r]
foreach line [split [read $fh] "\n"] {
  if {[regexp {^\s*(\d+)\s+([\d.Ee+-]+)\s+cells\s*$} $line -> count cell_area]} {
    set cells $count
    set area  $cell_area
  } elseif {[regexp {Number of cells:\s+(\d+)} $line -> count]} {
    set cells $count
  } elseif {[regexp {Chip area for (module|top module) .*:\s+([\d.]+)} $line -> kind chip_area]} {
    set area $chip_area
  }
}
close $fh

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

set verdict [expr {$worst < 0 || $unconstrained > 0 || $cells eq "?" ? "FAIL" : "PASS"}]
puts $sum "result $unit $verdict"
close $sum

set fh [open $out/summary.txt r]
puts [read $fh]
close $fh

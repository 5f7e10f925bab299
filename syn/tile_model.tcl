# ============================================================================
# tile_model.tcl : tile timing models at the slow and fast corners
# ============================================================================

set out    $::env(NK_OUT)
set root   [file normalize [file join [file dirname [info script]] ..]]
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

proc need_file {path} {
  if {![file exists $path]} {
    puts "tile_model: missing $path"
    exit 1
  }
  return $path
}

# ---------------------------------------------------------------- flow settings
# One "NAME: value" line per setting, as the flow printed them.
set flow {}
set fh [open [need_file $::env(NK_FLOW)] r]
foreach line [split [read $fh] "\n"] {
  if {[regexp {^([A-Z_]+): (.*)$} $line -> name value]} {
    dict set flow $name [string trim $value]
  }
}
close $fh
set design  [dict get $flow DESIGN_NAME]
set netlist [need_file [dict get $flow RESULTS_DIR]/1_2_yosys.v]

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
read_verilog $netlist
link_design $design
read_sdc $root/syn/nk.sdc
set sta_recovery_removal_checks_enabled 0

# ---------------------------------------------------------------- models
# The model holds the tile's own port timing. Port delays of the SDC are not
# part of it, because the cluster netlist supplies the real neighbours.
foreach corner {WC BC} {
  set start [clock seconds]
  write_timing_model -scene $corner -library_name ${design}_$corner -cell_name $design \
    $out/${design}_$corner.lib.part
  file rename -force $out/${design}_$corner.lib.part $out/${design}_$corner.lib
  puts [format "model %s %s written in %d s" $design $corner [expr {[clock seconds] - $start}]]
}

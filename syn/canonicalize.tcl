# ============================================================================
# canonicalize.tcl : design fixes ahead of synthesis
# ============================================================================

# ---------------------------------------------------------------- clock selector
# The lane ties the selector to clk_i until the monitor drives it. Flattened,
# that tie turns the clock gate enables into constants, and the timer then
# passes only the falling edge of clk_i through the ASAP7 gate, so the lane
# units behind it are left unclocked. Kept whole, the selector keeps its
# synchronizers, and clk_i and clk_test_i both reach those units.
setattr -mod -set keep_hierarchy 1 nk_clk_sel*

# ---------------------------------------------------------------- black boxes
# Slang hands a black box instance every parameter of its module, include
# files too, and OpenSTA cannot read parameters on an instance. They mean
# nothing to a black box, so they are removed.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach box $::env(SYNTH_BLACKBOXES) {
    set names {}
    foreach {match name} [regexp -all -inline {parameter \\(\S+)} \
                            [tee -q -s result.string dump t:$box]] {
      lappend names $name
    }
    set unset_args {}
    foreach name [lsort -unique $names] {
      lappend unset_args -unset $name
    }
    if {[llength $unset_args] > 0} {
      setparam {*}$unset_args t:$box
    }
  }
}

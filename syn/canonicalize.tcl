# ============================================================================
# canonicalize.tcl : modules kept whole through synthesis
# ============================================================================

# ---------------------------------------------------------------- clock selector
# The lane ties the selector to clk_i until the monitor drives it. Flattened,
# that tie turns the clock gate enables into constants, and the timer then
# passes only the falling edge of clk_i through the ASAP7 gate, so the lane
# units behind it are left unclocked. Kept whole, the selector keeps its
# synchronizers, and clk_i and clk_test_i both reach those units.
setattr -mod -set keep_hierarchy 1 nk_clk_sel*

// ============================================================================
// cover.vlt : coverage instrumentation of the RTL
// ============================================================================

`verilator_config

// Testbenches, monitors and bound checkers are not counted, and leaving them
// uninstrumented keeps the DPI-heavy monitors at their normal speed.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// The latch model of the clock gate stands in for the ASAP7 ICG cell and
// runs at every clock edge of every gate. With its counters the cluster
// runs took about 1.7 times as long, so it is not instrumented.
coverage_off -file "rtl/common/nk_clk_gate.v"
coverage_off -file "*/rtl/common/nk_clk_gate.v"

// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Macro simulation models carry the PDK's cell names, not the nk_ prefix.
lint_off -rule DECLFILENAME -file "*/rtl/sim/*"

// The shared include files declare every field; a module uses only some.
lint_off -rule UNUSEDPARAM

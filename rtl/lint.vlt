// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Macro simulation models carry the PDK's cell names, not the nk_ prefix.
lint_off -rule DECLFILENAME -file "*/rtl/sim/*"

// The shared include files declare every field; a module uses only some.
lint_off -rule UNUSEDPARAM

// Trace outputs of nk_core and nk_smem are left open in the tile; only the
// testbench observes them. The lane map of nk_vseq is left open too, because
// the tile takes its lane map from nk_xlane_spare.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/nk_tile.v"

// The synchronized reset is both the data of the second stage and the
// asynchronous reset of everything it feeds, as in every reset synchronizer.
lint_off -rule SYNCASYNCNET -file "*rtl/common/nk_rst_sync.v"

// Local vector port addresses are 8-byte aligned, so the tile port reads no
// byte offset of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/smem/nk_smem_tport.v" -match "*vlreq_addr_i*"

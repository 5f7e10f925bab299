# ============================================================================
# test.mk : nk_lhm unit testbench
# ============================================================================

LHM_TB_DIR   := $(BUILD)/lhm/tb
LHM_TB_FILES := dv/sva/lhm/nk_lhm_chk.sv dv/sva/lhm/nk_lhm_bind.sv dv/unit/lhm/nk_lhm_ref_pkg.sv \
                dv/unit/lhm/nk_lhm_tb.sv

.PHONY: build-lhm test-lhm
build-lhm: $(LHM_TB_DIR)/nk_lhm_tb

$(LHM_TB_DIR)/nk_lhm_tb: $(LHM_TB_FILES) rtl/nk_lhm.f $(wildcard rtl/lhm/*.v rtl/common/*.v rtl/include/*.vh)
	rm -rf $(LHM_TB_DIR) && mkdir -p $(LHM_TB_DIR)
	verilator --binary --timing --assert --timescale 1ns/1ps --build-jobs $(JOBS) -Wno-fatal -Wno-lint \
	  -Wno-style --top-module nk_lhm_tb --Mdir $(LHM_TB_DIR) -o nk_lhm_tb \
	  -f rtl/sim.f -f rtl/nk_lhm.f $(LHM_TB_FILES)

test-lhm: build-lhm
	$(LHM_TB_DIR)/nk_lhm_tb

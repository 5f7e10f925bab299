# ============================================================================
# test.mk : nk_lhm unit testbench
# ============================================================================

LHM_TB_DIR   := $(BUILD)/lhm/tb
LHM_TB_FILES := dv/sva/lhm/nk_lhm_chk.sv dv/sva/lhm/nk_lhm_bind.sv dv/sva/axi/nk_ep_buf_chk.sv \
                dv/sva/axi/nk_ep_buf_bind.sv dv/unit/lhm/nk_lhm_ref_pkg.sv \
                dv/unit/lhm/nk_lhm_tb.sv

.PHONY: build-lhm test-lhm
build-lhm: $(LHM_TB_DIR)/nk_lhm_tb

$(LHM_TB_DIR)/nk_lhm_tb: $(LHM_TB_FILES) rtl/nk_lhm.f $(wildcard rtl/lhm/*.v rtl/common/*.v rtl/include/*.vh) \
                         $(COVER_DEPS)
	rm -rf $(LHM_TB_DIR) && mkdir -p $(LHM_TB_DIR)
	verilator --binary --timing --assert --timescale 1ns/1ps --build-jobs $(JOBS) -Wno-fatal -Wno-lint \
	  -Wno-style --top-module nk_lhm_tb --Mdir $(LHM_TB_DIR) -o nk_lhm_tb $(COVER_FLAGS) \
	  -f rtl/sim.f -f rtl/nk_lhm.f $(LHM_TB_FILES)

test-lhm: build-lhm
	@rm -rf $(COVER_UNIT)/lhm && mkdir -p $(COVER_UNIT)/lhm
	$(LHM_TB_DIR)/nk_lhm_tb $(call cover_file,lhm,nk_lhm_tb)

# ---------------------------------------------------------------- pattern repository image
# lhm-patterns synthesizes one lane's ALU and MAC, fault-simulates random
# candidates with kyupy, adds targeted patterns from a SAT solver for the
# sampled faults they miss, and rewrites the committed image. lhm-coverage
# fault-simulates the committed image on a sample of stuck-at faults and
# fails below the requirements' 95%. It also judges every missed fault of
# the sample with the solver and prints the test coverage over the faults
# not proven untestable beside the stuck-at coverage. lhm-undetected lists
# the missed faults of that sample by kind and by signal, with their
# verdicts. lhm-untestable counts over every fault those that no lane test
# can detect by the structure of the netlist under the test's fixed inputs,
# and fails if the image detects one of them.
# None of them runs in make test, because each runs for minutes to tens of
# minutes. LHM_PAT_ARGS passes options such as --sample or --no-proofs.
LHM_PAT_TOOL  := dv/unit/lhm/lhm_patterns.py
LHM_PAT_IMAGE := sw/include/nk_lhm_patterns.h
LHM_PAT_ARGS  ?=

.PHONY: lhm-patterns lhm-coverage lhm-undetected lhm-untestable lhm-tools
lhm-tools:
	@python3 -c "import kyupy, numba" 2>/dev/null || python3 -m pip install kyupy==0.0.5 numba
	@command -v yices-sat >/dev/null || { echo "lhm-tools: yices-sat is not on PATH"; exit 1; }

lhm-patterns: lhm-tools
	python3 $(LHM_PAT_TOOL) generate --build $(BUILD)/lhm/patterns --image $(LHM_PAT_IMAGE) $(LHM_PAT_ARGS)

lhm-coverage: lhm-tools
	@mkdir -p $(BUILD)/lhm/patterns
	python3 $(LHM_PAT_TOOL) coverage --build $(BUILD)/lhm/patterns --image $(LHM_PAT_IMAGE) $(LHM_PAT_ARGS) \
	  | tee $(BUILD)/lhm/patterns/coverage.txt; exit $${PIPESTATUS[0]}

lhm-undetected: lhm-tools
	@mkdir -p $(BUILD)/lhm/patterns
	python3 $(LHM_PAT_TOOL) undetected --build $(BUILD)/lhm/patterns --image $(LHM_PAT_IMAGE) $(LHM_PAT_ARGS) \
	  | tee $(BUILD)/lhm/patterns/undetected.txt; exit $${PIPESTATUS[0]}

lhm-untestable: lhm-tools
	@mkdir -p $(BUILD)/lhm/patterns
	python3 $(LHM_PAT_TOOL) untestable --build $(BUILD)/lhm/patterns --image $(LHM_PAT_IMAGE) $(LHM_PAT_ARGS) \
	  | tee $(BUILD)/lhm/patterns/untestable.txt; exit $${PIPESTATUS[0]}

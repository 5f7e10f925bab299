# ============================================================================
# Makefile : lint, test, elab, formal, model and mutants of Nootka-MC
# ============================================================================

SHELL       := /bin/bash
.DEFAULT_GOAL := all
BUILD       := build
JOBS        ?= $(shell nproc)
export TMPDIR ?= /tmp

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

# ---------------------------------------------------------------- shipped builds
# Every rtl/nk_*.f is one shipped build: a unit with its own test or layout,
# the tile, or the cluster.
BUILDS      := $(sort $(patsubst rtl/%.f,%,$(wildcard rtl/nk_*.f)))
ELAB_TOPS   := $(BUILDS)

# ---------------------------------------------------------------- test fragments
UNIT_MK     := $(sort $(wildcard dv/unit/*/test.mk))
TEST_SUITES := $(patsubst dv/unit/%/test.mk,test-%,$(UNIT_MK))
include $(UNIT_MK)
include syn/syn.mk
include dv/formal/formal.mk
ifneq ($(wildcard dv/tb/top.mk),)
include dv/tb/top.mk
include $(wildcard dv/tests/*.mk)
TEST_SUITES += test-top
endif

.PHONY: all lint elab test model mutants mutants-vec mutants-draw clean
all: lint test elab

# ---------------------------------------------------------------- lint
LINT_STAMPS := $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(BUILDS)))

lint: $(LINT_STAMPS)
	@echo "lint: $(words $(BUILDS)) builds clean: $(BUILDS)"

$(BUILD)/lint/%.ok: rtl/%.f $(wildcard rtl/*/*.v rtl/include/*.vh) rtl/lint.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall --top-module $* rtl/lint.vlt -f rtl/sim.f -f rtl/$*.f
	$(SLANG) -q --top $* -Wextra -Werror -f rtl/sim.f -f rtl/$*.f
	@touch $@

# ---------------------------------------------------------------- elab
elab: $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(ELAB_TOPS)))
	@echo "elab: $(ELAB_TOPS) clean"

$(BUILD)/elab/%.ok: rtl/%.f $(wildcard rtl/*/*.v rtl/include/*.vh) syn/elab.tcl
	@mkdir -p $(@D)
	NK_TOP=$* $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl
	@touch $@

# ---------------------------------------------------------------- test
test:
	@mkdir -p $(BUILD)/test
	@status=0; for suite in $(TEST_SUITES); do \
	  echo "==== $$suite"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$suite 2>&1 | tee $(BUILD)/test/$$suite.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || { echo "$$suite: FAILED"; status=1; }; \
	  echo $$(( $$(date +%s) - start )) > $(BUILD)/test/$$suite.seconds; \
	done; \
	dv/test_summary.sh $(BUILD)/test $(TEST_SUITES) || status=1; \
	exit $$status

# ---------------------------------------------------------------- protocol models
MODELS := $(wildcard model/*.m)

model: $(addprefix $(BUILD)/model/,$(notdir $(MODELS:.m=.ok)))

$(BUILD)/model/%.ok: model/%.m
	@mkdir -p $(@D)
	rumur --output $(BUILD)/model/$*.c $<
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout 300 $(BUILD)/model/$* | tee $(BUILD)/model/$*.out
	grep -q "No error found" $(BUILD)/model/$*.out
	@touch $@

# ---------------------------------------------------------------- mutants
mutants:
	dv/mutants/run.py

# The nk_vseq and nk_vlsu rows need a cluster build each, which is too long
# for CI (Nootka-MC Verification, Section 2.2).
mutants-vec:
	dv/mutants/run.py --unit vec

mutants-draw:
	dv/mutants/draw.py

clean:
	rm -rf $(BUILD)

# ============================================================================
# Makefile : lint, test, elab, formal, model and mutants of Nootka-MC
# ============================================================================

SHELL       := /bin/bash
.DEFAULT_GOAL := all
BUILD       := build
JOBS        ?= $(shell nproc)
export TMPDIR ?= /tmp

# Verilator's C++ stays in its own files, not concatenated into as many
# groups as there are build jobs. A planted fault then changes a few small
# files, which are all that its copy recompiles, where grouped files of a
# megabyte or more changed and missed the compiler cache. Builds with any
# job count also share the cache.
VERILATOR   ?= verilator --output-groups 0
SLANG       ?= slang
YOSYS       ?= yosys

# ---------------------------------------------------------------- compiler cache
# Verilator's C++ goes through ccache where it is installed. A planted fault
# changes a few generated files, so a copy's testbench build recompiles only
# those against the cache that the tree's own build filled.
ifneq ($(shell command -v ccache),)
export OBJCACHE          ?= ccache
export CCACHE_DIR        ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# ---------------------------------------------------------------- shipped builds
# Every rtl/nk_*.f is one shipped build: a unit with its own test or layout,
# the tile, or the cluster.
BUILDS      := $(sort $(patsubst rtl/%.f,%,$(wildcard rtl/nk_*.f)))
ELAB_TOPS   := $(BUILDS)

# ---------------------------------------------------------------- test fragments
UNIT_MK     := $(sort $(wildcard dv/unit/*/test.mk))
TEST_SUITES := $(patsubst dv/unit/%/test.mk,test-%,$(UNIT_MK))
include dv/cover/cover.mk
include $(UNIT_MK)
include syn/syn.mk
include dv/gls/gls.mk
include dv/formal/formal.mk
ifneq ($(wildcard dv/tb/top.mk),)
include dv/tb/top.mk
include $(wildcard dv/tests/*.mk)
TEST_SUITES += test-top order-seeds
include dv/cover/cluster.mk
endif

.PHONY: all ci lint elab test model mutants mutants-vec mutants-draw clean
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
# The builds that several suites share come first, the cluster's, the
# longest, at their head. Then every suite runs at once with its own log,
# the corner-case counts are reported over the cluster runs, and the summary
# adds up every result line. Inside each suite the longest runs start first.
TEST_BUILDS := $(if $(TOP_SIM),build-cluster top-programs lhm-programs) \
               $(patsubst test-%,build-%,$(filter-out test-top,$(filter test-%,$(TEST_SUITES))))
BUILD_JOBS  ?= 4
TEST_RUNS   := $(addprefix $(BUILD)/test/,$(addsuffix .run,$(TEST_SUITES)))
TEST_STEPS   = $(if $(TOP_SIM),test-cover)
TEST_COVER  := $(filter %/cover-cluster.run,$(TEST_RUNS))
UNIT_RUNS   := $(addprefix $(BUILD)/test/,$(patsubst dv/unit/%/test.mk,test-%.run,$(UNIT_MK)))

.PHONY: test-builds $(TEST_RUNS) $(BUILD)/test/cover-cluster-runs.run
test-builds:
	$(MAKE) --no-print-directory -j$(BUILD_JOBS) JOBS=$(BUILD_JOBS) $(TEST_BUILDS)

test:
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/*.log $(BUILD)/test/*.seconds $(BUILD)/test/*.time
	@start=$$(date +%s); $(MAKE) --no-print-directory test-builds > $(BUILD)/test/builds.log 2>&1; \
	  status=$$?; echo "test builds: $$(( $$(date +%s) - start )) s, see $(BUILD)/test/builds.log"; \
	  [ $$status -eq 0 ] || { tail -n 40 $(BUILD)/test/builds.log; echo "test builds: FAILED"; }
	@$(MAKE) --no-print-directory -k -j$$(( $(words $(TEST_SUITES)) + 1 )) $(TEST_RUNS); \
	  $(if $(TOP_SIM),python3 dv/tb/cover_report.py $(TOP_BUILD)/log $(TOP_BUILD)/lhm $(COVER_DIR)/cover-cluster \
	    > $(BUILD)/test/test-cover.log 2>&1;) \
	  for suite in $(TEST_SUITES) $(TEST_STEPS); do \
	    echo "==== $$suite"; cat $(BUILD)/test/$$suite.log; done; \
	  dv/test_summary.sh $(BUILD)/test $(TEST_SUITES) $(TEST_STEPS)

# Programs that cover-cluster runs on the instrumented cluster, and the long
# programs of test-top-long in the release run, have their cluster check
# there, and so do the monitor scenarios of cover-cluster.
TEST_ELSEWHERE = $(if $(filter test-top,$*),TOP_ELSEWHERE="$(COVER_PROGS) $(TOP_LONG)") \
                 $(if $(filter lhm-top,$*),LHM_ELSEWHERE="$(COVER_SCENARIOS)")

# test-top holds the longest simulations, so the other suites run at a lower
# priority and fill the cores around them.
$(filter-out $(TEST_COVER),$(TEST_RUNS)): $(BUILD)/test/%.run:
	@$(RUN_TIME) -o $(BUILD)/test/$*.time $(if $(filter test-top,$*),,nice -n 5) \
	  $(MAKE) --no-print-directory $* $(TEST_ELSEWHERE) > $(BUILD)/test/$*.log 2>&1; \
	  status=$$?; $(RUN_SECONDS) $(BUILD)/test/$*.time > $(BUILD)/test/$*.seconds; \
	  [ $$status -eq 0 ] || echo "$*: FAILED" >> $(BUILD)/test/$*.log; \
	  echo "$*: exit $$status after $$(cat $(BUILD)/test/$*.seconds)"

# Each suite's wall and CPU seconds, the CPU time of every process it waited for
RUN_TIME    := /usr/bin/time -q -f "%e %U %S"
RUN_SECONDS := awk '{printf "%.0f s, %.0f CPU s\n", $$1, $$2 + $$3}'

# cover-cluster builds and runs beside the other suites, and its report,
# which merges the data of the unit testbenches, waits for their suites.
$(BUILD)/test/cover-cluster-runs.run:
	@date +%s > $(BUILD)/test/cover-cluster.start; \
	  $(RUN_TIME) -o $(BUILD)/test/cover-cluster.time nice -n 5 \
	    $(MAKE) --no-print-directory cover-cluster-runs > $(BUILD)/test/cover-cluster.log 2>&1

$(TEST_COVER): $(BUILD)/test/cover-cluster-runs.run $(UNIT_RUNS)
	@$(RUN_TIME) -a -o $(BUILD)/test/cover-cluster.time nice -n 5 \
	    $(MAKE) --no-print-directory cover-cluster-report >> $(BUILD)/test/cover-cluster.log 2>&1; \
	  status=$$?; awk -v wall=$$(( $$(date +%s) - $$(cat $(BUILD)/test/cover-cluster.start) )) \
	    '{cpu += $$2 + $$3} END {printf "%.0f s, %.0f CPU s\n", wall, cpu}' $(BUILD)/test/cover-cluster.time \
	    > $(BUILD)/test/cover-cluster.seconds; \
	  [ $$status -eq 0 ] || echo "cover-cluster: FAILED" >> $(BUILD)/test/cover-cluster.log; \
	  echo "cover-cluster: exit $$status after $$(cat $(BUILD)/test/cover-cluster.seconds)"

# ---------------------------------------------------------------- release run
# The checks that only a release run makes: the monitor-equivalence run over
# every program, the reset and AXI reruns of every listed program, every
# proof, the target measurements, the gate-level boot runs and the coverage
# of every program on the instrumented cluster. Each step keeps its log, and
# the summary gives each step's verdict and its figure lines.
RELEASE_STEPS := test-top-long test-top-reruns lhm-equiv-all formal svc fir lhm-fir lhm-coverage gls-all cover-all
RELEASE_RUNS  := $(addprefix $(BUILD)/release/,$(addsuffix .run,$(RELEASE_STEPS)))

.PHONY: release $(RELEASE_RUNS)
release:
	@mkdir -p $(BUILD)/release
	@rm -f $(BUILD)/release/*.log $(BUILD)/release/*.status
	@$(MAKE) --no-print-directory test-builds > $(BUILD)/release/builds.log 2>&1 || \
	  { tail -n 40 $(BUILD)/release/builds.log; echo "release: builds FAILED"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(words $(RELEASE_STEPS)) $(RELEASE_RUNS)
	@passed=0; failed=0; for step in $(RELEASE_STEPS); do \
	  read -r status seconds < $(BUILD)/release/$$step.status; \
	  verdict=PASS; [ "$$status" -eq 0 ] || verdict=FAIL; \
	  echo "$$step: $$verdict ($$seconds s)"; \
	  grep -E '^fir: cluster|^lhm-fir: |largest deviation|times the unloaded|worst ratio|stuck-at coverage|^formal: |^lhm-equiv-all: |^test-top-reruns: |^test-top-long: |^gls: |^gls-rtl: |^coverage: all RTL|^cover-all: |^KNOWN |^FAIL ' \
	    $(BUILD)/release/$$step.log | sed 's/^/    /'; \
	  [ "$$status" -eq 0 ] && passed=$$((passed + 1)) || failed=$$((failed + 1)); \
	done; echo "release: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

$(RELEASE_RUNS): $(BUILD)/release/%.run:
	@start=$$(date +%s); $(MAKE) --no-print-directory $* > $(BUILD)/release/$*.log 2>&1; \
	  echo "$$? $$(( $$(date +%s) - start ))" > $(BUILD)/release/$*.status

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
# Every row runs in CI. The nk_vseq and nk_vlsu rows build a cluster each
# and run the programs of dv/mutants/top_programs.txt; mutants-vec runs them
# alone.
mutants:
	dv/mutants/run.py

mutants-vec:
	dv/mutants/run.py --unit vec

# ---------------------------------------------------------------- CI
# The README's test command. The shared builds come first and fill the
# compiler cache. Lint and elab, whose cluster runs take one core for several
# minutes each, then run beside make test and the planted faults, and the last
# line adds up the test and planted-fault result lines.
ci:
	@mkdir -p $(BUILD)
	@date +%s > $(BUILD)/ci.start
	$(RUN_TIME) -o $(BUILD)/ci.time $(MAKE) --no-print-directory test-builds
	@$(RUN_TIME) -a -o $(BUILD)/ci.time $(MAKE) --no-print-directory -j$(JOBS) --output-sync=target \
	    test mutants lint elab 2>&1 | tee $(BUILD)/ci.log; \
	  status=$${PIPESTATUS[0]}; \
	  lines=$$(grep -E '^(test|mutants): [0-9]+ passed, [0-9]+ failed' $(BUILD)/ci.log); \
	  [ $$(grep -c . <<< "$$lines") -eq 2 ] || { echo "ci: a result line is missing"; status=1; }; \
	  passed=$$(awk '{for (i = 1; i < NF; i++) if ($$(i + 1) ~ /^passed/) s += $$i} END {print s + 0}' <<< "$$lines"); \
	  failed=$$(awk '{for (i = 1; i < NF; i++) if ($$(i + 1) ~ /^failed/) s += $$i} END {print s + 0}' <<< "$$lines"); \
	  echo "ci: $$(( $$(date +%s) - $$(cat $(BUILD)/ci.start) )) s on $(JOBS) cores," \
	    "$$(awk '{cpu += $$2 + $$3} END {printf "%.0f", cpu}' $(BUILD)/ci.time) CPU s"; \
	  echo "$$passed passed, $$failed failed"; \
	  [ $$status -eq 0 ] && [ $$failed -eq 0 ]

mutants-draw:
	dv/mutants/draw.py

clean:
	rm -rf $(BUILD)

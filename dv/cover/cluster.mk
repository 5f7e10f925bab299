# ============================================================================
# cluster.mk : instrumented cluster runs and the coverage report
# ============================================================================

COVER_LIST      := dv/cover/ci_programs.txt
COVER_PROGS     := $(shell awk '!/^\#/ && NF && $$1 !~ /^lhm:/ {print $$1}' $(COVER_LIST))
COVER_SCENARIOS := $(shell awk '!/^\#/ && $$1 ~ /^lhm:/ {sub(/^lhm:/, "", $$1); print $$1}' $(COVER_LIST))
COVER_ALL_SCENARIOS := $(shell awk '!/^\#/ && NF {print $$1}' $(LHM_CASES)/scenarios.txt)
COVER_UNITS     ?= $(patsubst dv/unit/%/test.mk,%,$(UNIT_MK))

# ---------------------------------------------------------------- runs
# $(1) suite name and folder under build/cover, $(2) programs, $(3) monitor
# scenarios. The scenarios run beside the programs on COVER_LHM_JOBS of the
# SIM_JOBS simulations. A failing run is counted by the report, so the runs
# never stop the suite.
COVER_LHM_JOBS ?= 1
cover_runs = \
  rm -rf $(COVER_DIR)/$(1)/log $(COVER_DIR)/$(1)/lhm; \
  $(if $(3),NK_JOBS=$(COVER_LHM_JOBS) NK_MAX_CYCLES=$(TOP_MAX_CYCLES) NK_LOGS=$(COVER_DIR)/$(1)/lhm \
    NK_LABEL="$(1) scenarios" NK_SCENARIOS="$(3)" \
    dv/tests/lhm_run.sh scenarios $(TOP_BUILD) "$(COVER_SIM)" $(CURDIR)/$(LHM_REPO) & ) \
  NK_JOBS=$$(( $(SIM_JOBS) > $(COVER_LHM_JOBS) ? $(SIM_JOBS) - $(if $(3),$(COVER_LHM_JOBS),0) : 1 )) \
    NK_MAX_CYCLES=$(TOP_MAX_CYCLES) NK_KINDS=cluster NK_LOGS=$(COVER_DIR)/$(1)/log NK_LABEL="$(1) runs" \
    dv/tb/run_programs.sh $(TOP_BUILD) $(MODEL_BUILD)/nk_iss "$(COVER_SIM)" $(2); \
  wait; true

# ---------------------------------------------------------------- report
# Every unit testbench folder must hold data, so the unit suites run first
# (make test and cover-all see to that).
cover_report = python3 dv/cover/rtl_coverage.py --label $(1) --out $(COVER_DIR)/$(1)/report \
  --exclusions dv/cover/exclusions.txt --known $(TOP_CASES)/known_issues.txt \
  --runs $(COVER_DIR)/$(1)/log $(if $(2),--runs $(COVER_DIR)/$(1)/lhm) \
  $(addprefix --unit $(COVER_UNIT)/,$(COVER_UNITS))

.PHONY: cover-build cover-cluster cover-cluster-runs cover-cluster-report cover-all cover-all-runs \
        cover-all-report cover-units
cover-build: $(COVER_SIM)

cover-cluster-runs: top-programs lhm-programs $(COVER_SIM)
	@$(call cover_runs,cover-cluster,$(COVER_PROGS),$(COVER_SCENARIOS))

cover-cluster-report:
	$(call cover_report,cover-cluster,$(COVER_SCENARIOS))

cover-cluster: cover-cluster-runs
	@$(MAKE) --no-print-directory cover-cluster-report

# The release run's coverage: every program and every monitor scenario on
# the instrumented cluster, after the unit testbenches are run again.
cover-units:
	@status=0; for unit in $(COVER_UNITS); do $(MAKE) --no-print-directory test-$$unit || status=1; done; \
	  exit $$status

cover-all-runs: top-programs lhm-programs $(COVER_SIM)
	@$(call cover_runs,cover-all,$(TOP_PROGS),$(COVER_ALL_SCENARIOS))

cover-all-report:
	$(call cover_report,cover-all,$(COVER_ALL_SCENARIOS))

cover-all:
	@$(MAKE) --no-print-directory cover-units > $(COVER_DIR)/units.log 2>&1 || \
	  echo "cover-all: a unit testbench failed, see $(COVER_DIR)/units.log"
	@$(MAKE) --no-print-directory cover-all-runs
	@$(MAKE) --no-print-directory cover-all-report

TEST_SUITES += $(if $(TOP_SIM),cover-cluster)

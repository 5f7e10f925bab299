# ============================================================================
# cover.mk : line and branch coverage of the RTL
# ============================================================================

COVER_DIR   := $(BUILD)/cover
COVER_UNIT  := $(COVER_DIR)/unit
COVER       ?= 1
COVER_FLAGS := $(if $(filter 1,$(COVER)),--coverage-line dv/cover/cover.vlt)

# Every instrumented build depends on this stamp, which changes only with
# COVER_FLAGS, so that switching coverage off or on rebuilds the testbenches.
COVER_STAMP := $(COVER_DIR)/flags
$(shell mkdir -p $(COVER_DIR) && { [ -f $(COVER_STAMP) ] && [ "$$(cat $(COVER_STAMP))" = "$(COVER_FLAGS)" ] || \
  echo "$(COVER_FLAGS)" > $(COVER_STAMP); })
COVER_DEPS  := $(COVER_STAMP) dv/cover/cover.vlt

# Data file plusarg of one unit testbench run, in the unit's own folder
cover_file = +verilator+coverage+file+$(COVER_UNIT)/$(1)/$(2).dat

# ---------------------------------------------------------------- report
# The run folders of the cluster suites of make test and the data folder of
# every instrumented unit testbench. A passing run that left no data fails
# the report. The nk_lhm testbench is built without coverage, because built
# with it two of its checks fail (hold_held, a visit seen after tests were
# switched off) where the plain build passes; nk_lhm is counted from the
# cluster runs alone.
COVER_RUNS  ?= $(if $(TOP_SIM),$(TOP_BUILD)/log $(TOP_BUILD)/lhm/scenarios $(TOP_BUILD)/lhm/equiv)
COVER_UNITS ?= $(filter-out lhm,$(patsubst dv/unit/%/test.mk,%,$(UNIT_MK)))

.PHONY: coverage
coverage:
	python3 dv/cover/rtl_coverage.py --out $(COVER_DIR)/report --exclusions dv/cover/exclusions.txt \
	  $(addprefix --runs ,$(COVER_RUNS)) $(addprefix --unit $(COVER_UNIT)/,$(COVER_UNITS))

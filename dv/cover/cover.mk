# ============================================================================
# cover.mk : coverage switches of the testbench builds
# ============================================================================

COVER_DIR   := $(BUILD)/cover
COVER_UNIT  := $(COVER_DIR)/unit

# ---------------------------------------------------------------- switches
# COVER instruments the unit testbenches. COVER_TOP instruments the shared
# cluster build, which test-top, lhm-top, lhm-equiv, the target
# measurements and the planted faults use. It stays at 0 so that their runs
# keep their speed; cover-cluster and cover-all build an instrumented copy
# of their own (dv/cover/cluster.mk).
COVER       ?= 1
COVER_TOP   ?= 0
COVER_FLAGS := $(if $(filter 1,$(COVER)),--coverage-line dv/cover/cover.vlt)

# Instrumented cluster builds add the test plan's cover points, which
# --coverage-user counts, and their own simulation loop.
COVER_TOP_FLAGS := --coverage-line --coverage-user dv/cover/cover.vlt
COVER_TOP_FILES := dv/cover/nk_cover_points.sv
COVER_TOP_MAIN  := dv/cover/nk_cover_main.cpp

# Each build depends on the stamp of its switch, which changes only with the
# switch, so that turning coverage off or on rebuilds the testbenches.
COVER_STAMP     := $(COVER_DIR)/unit.flags
COVER_TOP_STAMP := $(COVER_DIR)/top.flags
$(shell mkdir -p $(COVER_DIR) && \
  { [ -f $(COVER_STAMP) ] && [ "$$(cat $(COVER_STAMP))" = "$(COVER_FLAGS)" ] || \
    echo "$(COVER_FLAGS)" > $(COVER_STAMP); } && \
  { [ -f $(COVER_TOP_STAMP) ] && [ "$$(cat $(COVER_TOP_STAMP))" = "$(COVER_TOP)" ] || \
    echo "$(COVER_TOP)" > $(COVER_TOP_STAMP); })
COVER_DEPS      := $(COVER_STAMP) dv/cover/cover.vlt
COVER_TOP_DEPS  := $(COVER_TOP_STAMP) dv/cover/cover.vlt $(COVER_TOP_FILES) $(COVER_TOP_MAIN)

# Data file plusarg of one unit testbench run, in the unit's own folder
cover_file = +verilator+coverage+file+$(COVER_UNIT)/$(1)/$(2).dat

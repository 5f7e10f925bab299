# ============================================================================
# syn.mk : ASAP7 synthesis, timing and layout of Nootka-MC
# ============================================================================

SYN_BUILD    := $(BUILD)/syn
SYN_WORK     := $(CURDIR)/$(SYN_BUILD)/orfs
SYN_THREADS  ?= 3
STA          ?= sta
OPENROAD     ?= openroad

# Every file list except the cluster's is a unit; make synth takes the cluster.
SYN_UNITS    := $(sort $(filter-out cluster,$(patsubst nk_%,%,$(BUILDS))) \
                  rtr ni smem core vseq vlsu xlane lane lane_array tile)

# One tile and its router, laid out unit by unit.
PNR_UNITS    ?= rtr ni smem core vseq vlsu xlane lane

ORFS_MAKE     = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                WORK_HOME=$(SYN_WORK) \
                NUM_CORES=$(SYN_THREADS)

# Settings and folders of one flow run, read back from the flow so that the
# timing script reports what the flow used.
SYN_FLOW_VARS = DESIGN_NAME FLOW_VARIANT RESULTS_DIR REPORTS_DIR LOG_DIR ABC_AREA \
                SYNTH_HIERARCHICAL SYNTH_MINIMUM_KEEP_SIZE

# Synthesis of unit $(1) with extra flow settings $(2), settings file $(3).
# The flow does not see a change of config.mk or canonicalize.tcl, so a
# netlist older than them is removed first.
define syn_flow
$(ORFS_MAKE) NK_UNIT=$(1) $(2) $(addprefix print-,$(SYN_FLOW_VARS)) > $(3)
@results=$$(sed -n 's/^RESULTS_DIR: //p' $(3)); \
  if [ syn/config.mk -nt $$results/1_2_yosys.v ] || \
     [ syn/canonicalize.tcl -nt $$results/1_2_yosys.v ]; then \
    $(ORFS_MAKE) NK_UNIT=$(1) $(2) clean_synth; \
  fi
TMPDIR=/tmp $(ORFS_MAKE) NK_UNIT=$(1) $(2) synth
endef

.PHONY: synth pnr syn-tools $(addprefix synth-,$(SYN_UNITS) cluster) $(addprefix pnr-,$(PNR_UNITS))

# ---------------------------------------------------------------- tools
syn-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "syn: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@command -v $(STA) >/dev/null && command -v $(OPENROAD) >/dev/null || \
	  { echo "syn: $(STA) or $(OPENROAD) not on PATH"; exit 1; }

# ---------------------------------------------------------------- synthesis
# Yosys through the flow, then setup at the slow corner before placement. A
# flat unit gets a second, hierarchical run for its module table.
synth: synth-cluster

$(addprefix synth-,$(SYN_UNITS)): synth-%: syn-tools
	@mkdir -p $(SYN_BUILD)/$*
	$(call syn_flow,$*,,$(SYN_BUILD)/$*/flow.txt)
	@rm -f $(SYN_BUILD)/$*/modules.txt
	@if grep -q "^SYNTH_HIERARCHICAL: 0" $(SYN_BUILD)/$*/flow.txt; then \
	  $(MAKE) --no-print-directory syn-modules-$*; \
	fi
	NK_UNIT=$* \
	NK_FLOW=$(SYN_BUILD)/$*/flow.txt \
	NK_MODULES=$(SYN_BUILD)/$*/modules.txt \
	NK_OUT=$(SYN_BUILD)/$* \
	  $(STA) -no_init -no_splash -exit syn/sta_synth.tcl | tee $(SYN_BUILD)/$*/sta.log
	@grep -q "^result $* PASS$$" $(SYN_BUILD)/$*/summary.txt || \
	  { echo "synth-$*: negative slack, untimed endpoints or no summary, see $(SYN_BUILD)/$*/summary.txt"; exit 1; }

syn-modules-%:
	$(call syn_flow,$*,NK_MODULES=1,$(SYN_BUILD)/$*/modules.txt)

# ---------------------------------------------------------------- layout
# One layout at a time, so the units run in sequence.
pnr: syn-tools
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || exit 1; \
	done

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: syn-tools
	@mkdir -p $(SYN_BUILD)/$*
	$(ORFS_MAKE) NK_UNIT=$* $(addprefix print-,$(SYN_FLOW_VARS)) > $(SYN_BUILD)/$*/flow.txt
	TMPDIR=/tmp $(ORFS_MAKE) NK_UNIT=$* finish
	NK_FLOW=$(SYN_BUILD)/$*/flow.txt \
	NK_OUT=$(SYN_BUILD)/$* \
	  $(OPENROAD) -no_init -no_splash -exit syn/pnr_check.tcl | tee $(SYN_BUILD)/$*/pnr.log
	@grep -q "^pnr .* PASS$$" $(SYN_BUILD)/$*/pnr_summary.txt || \
	  { echo "pnr-$*: sign-off checks failed, see $(SYN_BUILD)/$*/pnr_summary.txt"; exit 1; }

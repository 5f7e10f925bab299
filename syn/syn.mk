# ============================================================================
# syn.mk : ASAP7 synthesis, timing and layout of Nootka-MC
# ============================================================================

SYN_BUILD    := $(BUILD)/syn
SYN_WORK     := $(CURDIR)/$(SYN_BUILD)/orfs
SYN_THREADS  ?= 4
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

syn_results   = $(SYN_WORK)/results/asap7/nk_$(1)/base
syn_reports   = $(SYN_WORK)/reports/asap7/nk_$(1)/base

.PHONY: synth pnr syn-tools $(addprefix synth-,$(SYN_UNITS) cluster) $(addprefix pnr-,$(PNR_UNITS))

# ---------------------------------------------------------------- tools
syn-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "syn: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@command -v $(STA) >/dev/null && command -v $(OPENROAD) >/dev/null || \
	  { echo "syn: $(STA) or $(OPENROAD) not on PATH"; exit 1; }

# ---------------------------------------------------------------- synthesis
# Yosys through the flow, then setup at the slow corner before placement.
synth: synth-cluster

$(addprefix synth-,$(SYN_UNITS) cluster): synth-%: syn-tools
	@mkdir -p $(SYN_BUILD)/$*
	TMPDIR=/tmp $(ORFS_MAKE) NK_UNIT=$* synth
	NK_UNIT=$* \
	NK_NETLIST=$(call syn_results,$*)/1_2_yosys.v \
	NK_STAT=$(call syn_reports,$*)/synth_stat.txt \
	NK_OUT=$(SYN_BUILD)/$* \
	  $(STA) -no_init -no_splash -exit syn/sta_synth.tcl | tee $(SYN_BUILD)/$*/sta.log
	@grep -q "^result $* PASS$$" $(SYN_BUILD)/$*/summary.txt || \
	  { echo "synth-$*: negative slack, untimed endpoints or no summary, see $(SYN_BUILD)/$*/summary.txt"; exit 1; }

# ---------------------------------------------------------------- layout
# One layout at a time, so the units run in sequence.
pnr: syn-tools
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || exit 1; \
	done

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: syn-tools
	@mkdir -p $(SYN_BUILD)/$*
	TMPDIR=/tmp $(ORFS_MAKE) NK_UNIT=$* finish
	NK_RESULTS=$(call syn_results,$*) \
	NK_REPORTS=$(call syn_reports,$*) \
	NK_OUT=$(SYN_BUILD)/$* \
	  $(OPENROAD) -no_init -no_splash -exit syn/pnr_check.tcl | tee $(SYN_BUILD)/$*/pnr.log
	@grep -q "^pnr .* PASS$$" $(SYN_BUILD)/$*/pnr_summary.txt || \
	  { echo "pnr-$*: sign-off checks failed, see $(SYN_BUILD)/$*/pnr_summary.txt"; exit 1; }

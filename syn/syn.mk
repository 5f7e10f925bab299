# ============================================================================
# syn.mk : ASAP7 synthesis, timing and layout of Nootka-MC
# ============================================================================

SYN_BUILD    := $(BUILD)/syn
SYN_WORK     := $(CURDIR)/$(SYN_BUILD)/orfs
SYN_THREADS  ?= 3
SYN_MODULES  ?= 1
STA          ?= sta
OPENROAD     ?= openroad

# Every file list except the tile's and the cluster's is a unit; make synth
# takes the cluster.
SYN_UNITS    := $(sort $(filter-out cluster tile,$(patsubst nk_%,%,$(BUILDS))) \
                  rtr ni smem core vseq vlsu xlane lane lane_array)

# Blocks that the tile and the cluster keep as black boxes. Each is
# synthesized once. A tile unit becomes a timing model unless TILE_LINKED
# names it, in which case the tile links its netlist. The tile becomes a
# timing model of its own, and the edge nodes of the cluster are linked as
# netlists.
SYN_BLOCKS   := $(SYN_BUILD)/blocks
TILE_UNITS   := core vseq lane xlane vlsu smem ni rtr
EDGE_UNITS   := axi part lhm

# nk_smem is linked, so that the tile and the tile's model hold its netlist
# rather than its model (Nootka-MC Implementation, Section 5).
TILE_LINKED  ?= smem
TILE_MODELED  = $(filter-out $(TILE_LINKED),$(TILE_UNITS))
TILE_BOXES    = NK_MODELS="$(foreach unit,$(TILE_MODELED),$(SYN_BLOCKS)/$(unit)/nk_$(unit))" \
                NK_LINKED="$(foreach unit,$(TILE_LINKED),$(SYN_BLOCKS)/$(unit)/flow.txt)" \
                NK_BOXES="$(foreach unit,$(TILE_UNITS),$(SYN_BLOCKS)/$(unit)/count.txt)"
SYN_MODELS_WC = $(addprefix syn-model-,$(addsuffix -WC,$(TILE_MODELED)))
SYN_MODELS_BC = $(addprefix syn-model-,$(addsuffix -BC,$(TILE_MODELED)))

# One tile and its router, laid out unit by unit.
PNR_UNITS    ?= rtr ni smem core vseq vlsu xlane lane

# Port budgets of a unit run. make synth-tile writes the table measured on the
# tile, and a unit run uses it where it exists. Without it every net between
# blocks is split evenly (syn/nk_ports.sdc). SYN_BUDGET= forces the even split.
SYN_BUDGET_TABLE := $(CURDIR)/$(SYN_BLOCKS)/tile/budget.tcl
SYN_BUDGET   ?= $(wildcard $(SYN_BUDGET_TABLE))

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
# netlist older than them is removed first. With $(4) set, the run stops at the
# Yosys netlist.
define syn_flow
$(ORFS_MAKE) NK_UNIT=$(1) $(2) $(addprefix print-,$(SYN_FLOW_VARS)) > $(3)
@results=$$(sed -n 's/^RESULTS_DIR: //p' $(3)); \
  if [ syn/config.mk -nt $$results/1_2_yosys.v ] || \
     [ syn/canonicalize.tcl -nt $$results/1_2_yosys.v ]; then \
    $(ORFS_MAKE) NK_UNIT=$(1) $(2) clean_synth; \
  fi
TMPDIR=/tmp $(ORFS_MAKE) NK_UNIT=$(1) $(2) \
  $(if $(4),$$(sed -n 's/^RESULTS_DIR: //p' $(3))/1_2_yosys.v,synth)
endef

.PHONY: synth pnr syn-tools $(addprefix synth-,$(SYN_UNITS) tile cluster) $(addprefix syn-netlist-,$(SYN_UNITS)) \
        $(addprefix syn-block-,$(TILE_UNITS) $(EDGE_UNITS) tile) $(addprefix pnr-,$(PNR_UNITS)) \
        $(SYN_MODELS_WC) $(SYN_MODELS_BC) syn-model-tile-WC syn-model-tile-BC

# ---------------------------------------------------------------- tools
syn-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "syn: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@command -v $(STA) >/dev/null && command -v $(OPENROAD) >/dev/null || \
	  { echo "syn: $(STA) or $(OPENROAD) not on PATH"; exit 1; }

# ---------------------------------------------------------------- synthesis
# Yosys through the flow, then setup at the slow corner before placement. A
# flat unit gets a second, hierarchical run for its module table, which
# SYN_MODULES=0 leaves out. The flat netlist is the one that the block of
# make synth uses, so after make synth a unit run only adds its timing.
synth: synth-cluster

$(addprefix synth-,$(SYN_UNITS)): synth-%: syn-tools
	@mkdir -p $(SYN_BUILD)/$*
	$(call syn_flow,$*,,$(SYN_BUILD)/$*/flow.txt)
	@rm -f $(SYN_BUILD)/$*/modules.txt $(SYN_BUILD)/$*/summary.txt
	@if [ "$(SYN_MODULES)" = 1 ] && grep -q "^SYNTH_HIERARCHICAL: 0" $(SYN_BUILD)/$*/flow.txt; then \
	  $(MAKE) --no-print-directory syn-modules-$*; \
	fi
	NK_UNIT=$* \
	NK_FLOW=$(SYN_BUILD)/$*/flow.txt \
	NK_BUDGET=$(SYN_BUDGET) \
	$(if $(filter 1,$(SYN_MODULES)),NK_MODULES=$(SYN_BUILD)/$*/modules.txt) \
	NK_OUT=$(SYN_BUILD)/$* \
	NK_THREADS=$(SYN_THREADS) \
	  $(STA) -no_init -no_splash -exit syn/sta_synth.tcl | tee $(SYN_BUILD)/$*/sta.log
	@grep -q "^result $* PASS$$" $(SYN_BUILD)/$*/summary.txt || \
	  { echo "synth-$*: negative slack, untimed endpoints or no summary, see $(SYN_BUILD)/$*/summary.txt"; exit 1; }

syn-modules-%:
	$(call syn_flow,$*,NK_MODULES=1,$(SYN_BUILD)/$*/modules.txt)

# The flat netlist alone, for the gate-level run (dv/gls).
$(addprefix syn-netlist-,$(SYN_UNITS)): syn-netlist-%: syn-tools
	@mkdir -p $(SYN_BUILD)/$*
	$(call syn_flow,$*,,$(SYN_BUILD)/$*/flow.txt,netlist)

# ---------------------------------------------------------------- blocks
# A block run stops at the Yosys netlist, times it at both corners and writes
# its count. The timing is redone only when the count is older than the
# netlist, the scripts or the counts of the blocks inside. Negative slack of a
# block is left to its own synth-<unit> target.
define syn_block_sta
@count=$(SYN_BLOCKS)/$(1)/count.txt; \
  netlist=$$(sed -n 's/^RESULTS_DIR: //p' $(SYN_BLOCKS)/$(1)/flow.txt)/1_2_yosys.v; \
  for input in $$netlist syn/sta_synth.tcl syn/nk.sdc syn/nk_ports.sdc $(3); do \
    [ $$count -nt $$input ] || stale=1; \
  done; \
  [ -z "$$stale" ] && echo "syn-block-$(1): timing up to date"; \
  [ -z "$$stale" ] || { \
    echo "syn-block-$(1): timing at WC and BC"; \
    rm -f $$count; \
    NK_UNIT=$(1) \
    NK_FLOW=$(SYN_BLOCKS)/$(1)/flow.txt \
    NK_CORNERS="WC BC" \
    NK_OUT=$(SYN_BLOCKS)/$(1) \
    NK_THREADS=$(SYN_THREADS) \
    $(2) \
      $(STA) -no_init -no_splash -exit syn/sta_synth.tcl > $(SYN_BLOCKS)/$(1)/sta.log 2>&1 || \
      { tail $(SYN_BLOCKS)/$(1)/sta.log; exit 1; }; \
  }
@test -f $(SYN_BLOCKS)/$(1)/count.txt && grep -q "^result $(1) " $(SYN_BLOCKS)/$(1)/summary.txt || \
  { echo "syn-block-$(1): no count or summary"; exit 1; }
endef

# The model of block $(1) at corner $(2), with extra settings $(3). It is
# written again when it is older than the block's count.
define syn_model
@model=$(SYN_BLOCKS)/$(1)/nk_$(1)_$(2).lib; \
  if [ -f $$model ] && [ $$model -nt $(SYN_BLOCKS)/$(1)/count.txt ]; then \
    echo "syn-model-$(1)-$(2): model up to date"; \
  else \
    echo "syn-model-$(1)-$(2): writing $$model"; \
    rm -f $$model; \
    NK_UNIT=$(1) \
    NK_FLOW=$(SYN_BLOCKS)/$(1)/flow.txt \
    NK_CORNERS=$(2) \
    NK_MODEL=1 \
    NK_OUT=$(SYN_BLOCKS)/$(1) \
    NK_THREADS=$(SYN_THREADS) \
    $(3) \
      $(STA) -no_init -no_splash -exit syn/sta_synth.tcl > $(SYN_BLOCKS)/$(1)/model_$(2).log 2>&1 || \
      { tail $(SYN_BLOCKS)/$(1)/model_$(2).log; exit 1; }; \
    test -f $$model || { echo "syn-model-$(1)-$(2): no model written"; exit 1; }; \
  fi
endef

$(addprefix syn-block-,$(TILE_UNITS) $(EDGE_UNITS)): syn-block-%: syn-tools
	@mkdir -p $(SYN_BLOCKS)/$*
	$(call syn_flow,$*,,$(SYN_BLOCKS)/$*/flow.txt,netlist)
	$(call syn_block_sta,$*)

$(SYN_MODELS_WC): syn-model-%-WC: syn-block-%
	$(call syn_model,$*,WC)

$(SYN_MODELS_BC): syn-model-%-BC: syn-block-%
	$(call syn_model,$*,BC)

# The tile netlist holds the glue between its units, with every unit a black
# box read as its model or linked as its netlist. linked.txt changes only
# with TILE_LINKED, so that another choice of linked units times the tile
# again.
syn-block-tile: syn-tools $(SYN_MODELS_WC) $(SYN_MODELS_BC) $(addprefix syn-block-,$(TILE_UNITS))
	@mkdir -p $(SYN_BLOCKS)/tile
	@echo "$(TILE_LINKED)" | cmp -s - $(SYN_BLOCKS)/tile/linked.txt || \
	  echo "$(TILE_LINKED)" > $(SYN_BLOCKS)/tile/linked.txt
	$(call syn_flow,tile,,$(SYN_BLOCKS)/tile/flow.txt,netlist)
	$(call syn_block_sta,tile,$(TILE_BOXES) NK_BUDGET_OUT=$(SYN_BUDGET_TABLE),syn/sta_links.tcl $(SYN_BLOCKS)/tile/linked.txt $(foreach unit,$(TILE_UNITS),$(SYN_BLOCKS)/$(unit)/count.txt $(if $(filter $(unit),$(TILE_MODELED)),$(SYN_BLOCKS)/$(unit)/nk_$(unit)_WC.lib $(SYN_BLOCKS)/$(unit)/nk_$(unit)_BC.lib)))

syn-model-tile-WC syn-model-tile-BC: syn-model-tile-%: syn-block-tile
	$(call syn_model,tile,$*,$(TILE_BOXES))

synth-tile: syn-block-tile
	@cat $(SYN_BLOCKS)/tile/summary.txt
	@grep -q "^result tile PASS$$" $(SYN_BLOCKS)/tile/summary.txt || \
	  { echo "synth-tile: negative slack, untimed endpoints or no summary, see $(SYN_BLOCKS)/tile/summary.txt"; exit 1; }

# The cluster netlist holds the reset synchronizer and the wiring, with the
# sixteen tiles read as the tile model and nk_axi, nk_part and nk_lhm linked
# in full from their own netlists. The tile's models are listed first, so
# that make -j starts their longer chain first.
synth-cluster: syn-tools syn-model-tile-WC syn-model-tile-BC $(addprefix syn-block-,$(EDGE_UNITS))
	@mkdir -p $(SYN_BUILD)/cluster
	$(call syn_flow,cluster,,$(SYN_BUILD)/cluster/flow.txt,netlist)
	@rm -f $(SYN_BUILD)/cluster/summary.txt
	NK_UNIT=cluster \
	NK_FLOW=$(SYN_BUILD)/cluster/flow.txt \
	NK_MODELS=$(SYN_BLOCKS)/tile/nk_tile \
	NK_LINKED="$(foreach unit,$(EDGE_UNITS),$(SYN_BLOCKS)/$(unit)/flow.txt)" \
	NK_BOXES="$(foreach unit,tile $(EDGE_UNITS),$(SYN_BLOCKS)/$(unit)/count.txt)" \
	NK_CORNERS="WC BC" \
	NK_HOLD=1 \
	NK_THREADS=$(SYN_THREADS) \
	NK_OUT=$(SYN_BUILD)/cluster \
	  $(STA) -no_init -no_splash -exit syn/sta_synth.tcl | tee $(SYN_BUILD)/cluster/sta.log
	@grep -q "^result cluster PASS$$" $(SYN_BUILD)/cluster/summary.txt || \
	  { echo "synth: negative slack, untimed endpoints or no summary, see $(SYN_BUILD)/cluster/summary.txt"; exit 1; }

# ---------------------------------------------------------------- layout
# One layout at a time, so the units run in sequence.
pnr: syn-tools
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || exit 1; \
	done

# The flow fixes the port delays when it writes 1_synth.sdc, so a layout whose
# constraints are older than the budget table starts again from there.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: syn-tools
	@mkdir -p $(SYN_BUILD)/$*
	$(ORFS_MAKE) NK_UNIT=$* $(addprefix print-,$(SYN_FLOW_VARS)) > $(SYN_BUILD)/$*/flow.txt
	@results=$$(sed -n 's/^RESULTS_DIR: //p' $(SYN_BUILD)/$*/flow.txt); \
	  for input in syn/nk_ports.sdc $(SYN_BUDGET); do \
	    [ $$input -nt $$results/1_synth.sdc ] && rm -f $$results/1_synth.sdc $$results/1_synth.odb; \
	  done; true
	TMPDIR=/tmp $(ORFS_MAKE) NK_UNIT=$* NK_BUDGET=$(SYN_BUDGET) finish
	NK_FLOW=$(SYN_BUILD)/$*/flow.txt \
	NK_OUT=$(SYN_BUILD)/$* \
	  $(OPENROAD) -no_init -no_splash -exit syn/pnr_check.tcl | tee $(SYN_BUILD)/$*/pnr.log
	@grep -q "^pnr .* PASS$$" $(SYN_BUILD)/$*/pnr_summary.txt || \
	  { echo "pnr-$*: sign-off checks failed, see $(SYN_BUILD)/$*/pnr_summary.txt"; exit 1; }

# ============================================================================
# gls.mk : gate-level boot run in Icarus Verilog
# ============================================================================

GLS_BUILD      := $(BUILD)/gls
GLS_CC         ?= riscv64-unknown-elf-gcc
GLS_NM         ?= riscv64-unknown-elf-nm
GLS_OBJCOPY    ?= riscv64-unknown-elf-objcopy
IVERILOG       ?= iverilog
VVP            ?= vvp

# Units simulated from their synthesized netlists, the routed one where a
# layout exists. Tile 0 takes the tile units, so a lane netlist, which keeps
# nk_clk_sel as a module of its own, cannot be named here. make gls-rtl runs
# the same boot with the RTL of nk_core.
GLS_UNITS      ?= core axi part lhm
GLS_RTL_UNITS  ?= $(filter-out core,$(GLS_UNITS))
GLS_MAX_CYCLES ?= 3000

# ---------------------------------------------------------------- program
# The testbench computes the expected results from the same three values.
GLS_TERMS      := 8
GLS_ADDEND     := 130
GLS_TILE_WORD  := 0x10000040
GLS_VALUES     := -DGLS_TERMS=$(GLS_TERMS) -DGLS_ADDEND=$(GLS_ADDEND)

$(GLS_BUILD)/gls_boot.elf: dv/gls/gls_boot.S dv/sw/nk_link.ld
	@mkdir -p $(@D)
	$(GLS_CC) -march=rv64ima_zicsr -mabi=lp64 -mcmodel=medany -static -nostdlib -nostartfiles \
	  $(GLS_VALUES) -DGLS_TILE_WORD=$(GLS_TILE_WORD) -T dv/sw/nk_link.ld \
	  -Wl,--no-warn-rwx-segments -o $@ $<

$(GLS_BUILD)/gls_boot.hex: $(GLS_BUILD)/gls_boot.elf
	$(GLS_OBJCOPY) -O verilog --change-addresses=-0x80000000 $< $@

# ---------------------------------------------------------------- sources
# File lists expanded in place, less the RTL of every unit that a netlist
# replaces.
gls_flist = $(foreach word,$(shell sed -e 's|//.*||' -e 's|^-f  *|-f:|' $(1)), \
              $(if $(filter -f:%,$(word)),$(call gls_flist,$(patsubst -f:%,%,$(word))),$(word)))

GLS_CELLS      := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
gls_replaced    = $(filter-out %/nk_lane_array.v, \
                    $(foreach unit,$(1),$(wildcard rtl/*/nk_$(unit).v rtl/*/nk_$(unit)_*.v)))
gls_rtl         = $(filter-out rtl/top/nk_cluster.v $(call gls_replaced,$(1)), \
                    $(call gls_flist,rtl/sim.f) $(call gls_flist,rtl/nk_cluster.f))

# ---------------------------------------------------------------- run
# The run starts every flip-flop unknown, boots hart 0 of tile 0 and checks
# the results and the cluster's control outputs. Arguments: the units read
# as netlists, the run folder and the target's name.
define gls_run
@test -d "$(GLS_CELLS)" || { echo "$(3): FAIL no ASAP7 cell models in $(GLS_CELLS)"; exit 1; }
@command -v $(IVERILOG) >/dev/null || { echo "$(3): FAIL $(IVERILOG) not on PATH"; exit 1; }
@mkdir -p $(2)
@{ echo dv/gls/nk_gls_tb.v; ls $(GLS_CELLS)/*RVT*.v $(GLS_CELLS)/empty.v; \
   for word in $(call gls_rtl,$(1)) dv/gls/nk_gls_row0.v; do echo $$word; done; \
   for unit in $(1); do \
     results=$$(sed -n 's/^RESULTS_DIR: //p' $(SYN_BUILD)/$$unit/flow.txt); \
     if [ -f $$results/6_final.v ]; then echo $$results/6_final.v; else echo $$results/1_2_yosys.v; fi; \
   done; } > $(2)/sources.f
@start=$$(date +%s); \
  $(IVERILOG) -g2005 -DNK_GLS_DUT=nk_gls_row0 $(GLS_VALUES) -s nk_gls_tb \
    -o $(2)/gls.vvp -c $(2)/sources.f > $(2)/compile.log 2>&1 || \
    { grep -v "sorry: ifnone" $(2)/compile.log | head -20; echo "$(3): FAIL compile"; exit 1; }; \
  built=$$(date +%s); \
  tohost=$$($(GLS_NM) $(GLS_BUILD)/gls_boot.elf | awk '$$3 == "tohost" {print $$1}'); \
  result=$$($(GLS_NM) $(GLS_BUILD)/gls_boot.elf | awk '$$3 == "gls_result" {print $$1}'); \
  $(VVP) -n $(2)/gls.vvp +hex=$(GLS_BUILD)/gls_boot.hex +tohost=$$tohost \
    +result=$$result +max_cycles=$(GLS_MAX_CYCLES) > $(2)/gls.log 2>&1; \
  cat $(2)/gls.log; \
  echo "$(3): netlists of $(1), compile $$(( built - start )) s, run $$(( $$(date +%s) - built )) s"; \
  grep -q "^gls: PASS" $(2)/gls.log
endef

.PHONY: gls gls-rtl gls-all
gls-all: gls gls-rtl

gls: $(GLS_BUILD)/gls_boot.hex $(addprefix syn-netlist-,$(GLS_UNITS))
	$(call gls_run,$(GLS_UNITS),$(GLS_BUILD)/netlist,gls)

gls-rtl: $(GLS_BUILD)/gls_boot.hex $(addprefix syn-netlist-,$(GLS_RTL_UNITS))
	$(call gls_run,$(GLS_RTL_UNITS),$(GLS_BUILD)/rtl,gls-rtl)

# ============================================================================
# test.mk : lane datapath testbench
# ============================================================================

LANE_BUILD := $(BUILD)/lane
LANE_RTL   := $(sort $(wildcard rtl/vec/nk_lane*.v rtl/vec/nk_xlane*.v))
LANE_SVA   := dv/sva/lane/nk_lane_queue_chk.sv dv/sva/lane/nk_lane_bank_chk.sv \
              dv/sva/lane/nk_lane_test_chk.sv dv/sva/lane/nk_xlane_spare_chk.sv \
              dv/sva/lane/nk_xlane_chk.sv dv/sva/lane/nk_lane_bind.sv
LANE_TB    := dv/unit/lane/tb_lane.sv dv/unit/lane/lane_gen.c dv/unit/lane/lane_ref.c

.PHONY: build-lane test-lane
build-lane: $(LANE_BUILD)/Vtb_lane

# Registers that reset does not set start from random values.
test-lane: $(LANE_BUILD)/Vtb_lane
	@rm -rf $(COVER_UNIT)/lane && mkdir -p $(COVER_UNIT)/lane
	$(LANE_BUILD)/Vtb_lane +verilator+rand+reset+2 +verilator+seed+1 $(call cover_file,lane,tb_lane)

$(LANE_BUILD)/Vtb_lane: rtl/nk_lane_array.f $(LANE_RTL) $(LANE_SVA) $(LANE_TB) dv/unit/lane/lane_ref.h sw/include/nk_lhm_patterns.h rtl/include/nk_lane.vh rtl/include/nk_lane_fn.vh \
                           $(COVER_DEPS)
	@mkdir -p $(LANE_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique -j $(JOBS) -Wno-fatal --top-module tb_lane \
	  -CFLAGS "-O1 -I$(CURDIR)/dv/unit/lane -I$(CURDIR)/sw/include" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --Mdir $(LANE_BUILD)/obj \
	  -o ../Vtb_lane -f rtl/sim.f -f rtl/nk_lane_array.f $(LANE_SVA) $(LANE_TB) $(COVER_FLAGS)

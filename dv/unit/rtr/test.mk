# ============================================================================
# test.mk : router mesh testbench
# ============================================================================

RTR_TB_DIR := $(BUILD)/rtr/tb

.PHONY: build-rtr test-rtr
build-rtr: $(RTR_TB_DIR)/nk_rtr_tb

test-rtr: build-rtr
	@rm -rf $(COVER_UNIT)/rtr && mkdir -p $(COVER_UNIT)/rtr
	$(RTR_TB_DIR)/nk_rtr_tb $(call cover_file,rtr,nk_rtr_tb)

# The mesh's C++ is built without optimization: at Verilator's default it
# took 1,045 CPU seconds to compile for a 20-second run, at -O0 242 seconds
# for a 76-second run.
$(RTR_TB_DIR)/nk_rtr_tb: dv/unit/rtr/nk_rtr_tb.f rtl/nk_rtr.f $(wildcard dv/unit/rtr/*.sv dv/sva/rtr/*.sv rtl/rtr/*.v rtl/common/*.v rtl/include/*.vh) \
                          $(COVER_DEPS)
	@mkdir -p $(RTR_TB_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps --top-module nk_rtr_tb \
	  -Mdir $(RTR_TB_DIR) -o nk_rtr_tb -j $(JOBS) -f rtl/sim.f -f dv/unit/rtr/nk_rtr_tb.f $(COVER_FLAGS) \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

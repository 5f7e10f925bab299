# ============================================================================
# test.mk : router mesh testbench
# ============================================================================

RTR_TB_DIR := $(BUILD)/rtr/tb

.PHONY: build-rtr test-rtr
build-rtr: $(RTR_TB_DIR)/nk_rtr_tb

test-rtr: build-rtr
	@rm -rf $(COVER_UNIT)/rtr && mkdir -p $(COVER_UNIT)/rtr
	$(RTR_TB_DIR)/nk_rtr_tb $(call cover_file,rtr,nk_rtr_tb)

$(RTR_TB_DIR)/nk_rtr_tb: dv/unit/rtr/nk_rtr_tb.f rtl/nk_rtr.f $(wildcard dv/unit/rtr/*.sv dv/sva/rtr/*.sv rtl/rtr/*.v rtl/common/*.v rtl/include/*.vh) \
                          $(COVER_DEPS)
	@mkdir -p $(RTR_TB_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps --top-module nk_rtr_tb \
	  -Mdir $(RTR_TB_DIR) -o nk_rtr_tb -j $(JOBS) -f rtl/sim.f -f dv/unit/rtr/nk_rtr_tb.f $(COVER_FLAGS)

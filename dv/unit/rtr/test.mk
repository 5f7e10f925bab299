# ============================================================================
# test.mk : router mesh testbench and arbiter proof
# ============================================================================

RTR_TB_DIR := $(BUILD)/rtr/tb

.PHONY: build-rtr test-rtr formal-rtr
build-rtr: $(RTR_TB_DIR)/nk_rtr_tb

test-rtr: build-rtr
	$(RTR_TB_DIR)/nk_rtr_tb

$(RTR_TB_DIR)/nk_rtr_tb: dv/unit/rtr/nk_rtr_tb.f rtl/nk_rtr.f $(wildcard dv/unit/rtr/*.sv dv/sva/rtr/*.sv rtl/rtr/*.v rtl/common/*.v rtl/include/*.vh)
	@mkdir -p $(RTR_TB_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps --top-module nk_rtr_tb \
	  -Mdir $(RTR_TB_DIR) -o nk_rtr_tb -j $(JOBS) -f rtl/sim.f -f dv/unit/rtr/nk_rtr_tb.f

formal-rtr:
	sby -f --prefix $(BUILD)/rtr/formal/arb dv/unit/rtr/formal/nk_rtr_arb.sby

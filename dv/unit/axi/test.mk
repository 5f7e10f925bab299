# ============================================================================
# test.mk : nk_axi unit testbench
# ============================================================================

AXI_TB_DIR   := $(BUILD)/axi/tb
AXI_TB_FILES := dv/sva/axi/nk_axi4_chk.sv dv/sva/axi/nk_axi_chk.sv dv/sva/axi/nk_axi_port_chk.sv \
                dv/sva/axi/nk_ep_buf_chk.sv dv/sva/axi/nk_ep_buf_bind.sv \
                dv/sva/axi/nk_axi_bind.sv dv/unit/axi/nk_axi_tb.sv

.PHONY: build-axi test-axi
build-axi: $(AXI_TB_DIR)/nk_axi_tb

$(AXI_TB_DIR)/nk_axi_tb: $(AXI_TB_FILES) rtl/nk_axi.f $(wildcard rtl/axi/*.v rtl/common/*.v rtl/include/*.vh) \
                         $(COVER_DEPS)
	rm -rf $(AXI_TB_DIR) && mkdir -p $(AXI_TB_DIR)
	verilator --binary --timing --assert --timescale 1ns/1ps --build-jobs $(JOBS) -Wno-fatal -Wno-lint \
	  -Wno-style --top-module nk_axi_tb --Mdir $(AXI_TB_DIR) -o nk_axi_tb $(COVER_FLAGS) \
	  -f rtl/sim.f -f rtl/nk_axi.f $(AXI_TB_FILES)

test-axi: build-axi
	@rm -rf $(COVER_UNIT)/axi && mkdir -p $(COVER_UNIT)/axi
	$(AXI_TB_DIR)/nk_axi_tb $(call cover_file,axi,nk_axi_tb)

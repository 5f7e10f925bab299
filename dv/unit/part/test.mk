# ============================================================================
# test.mk : nk_part unit testbench
# ============================================================================

PART_TB_DIR   := $(BUILD)/part/tb
PART_TB_FILES := dv/sva/part/nk_axil_chk.sv dv/sva/part/nk_part_chk.sv dv/sva/part/nk_part_bind.sv \
                 dv/sva/part/nk_part_commit_chk.sv dv/sva/part/nk_part_commit_bind.sv \
                 dv/sva/axi/nk_ep_buf_chk.sv dv/sva/axi/nk_ep_buf_bind.sv \
                 dv/unit/part/nk_part_tb.sv

.PHONY: build-part test-part
build-part: $(PART_TB_DIR)/nk_part_tb

$(PART_TB_DIR)/nk_part_tb: $(PART_TB_FILES) rtl/nk_part.f $(wildcard rtl/part/*.v rtl/common/*.v rtl/include/*.vh) \
                           $(COVER_DEPS)
	rm -rf $(PART_TB_DIR) && mkdir -p $(PART_TB_DIR)
	verilator --binary --timing --assert --timescale 1ns/1ps --build-jobs $(JOBS) -Wno-fatal -Wno-lint \
	  -Wno-style --top-module nk_part_tb --Mdir $(PART_TB_DIR) -o nk_part_tb $(COVER_FLAGS) \
	  -f rtl/sim.f -f rtl/nk_part.f $(PART_TB_FILES)

test-part: build-part
	@rm -rf $(COVER_UNIT)/part && mkdir -p $(COVER_UNIT)/part
	$(PART_TB_DIR)/nk_part_tb $(call cover_file,part,nk_part_tb)

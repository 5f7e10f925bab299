# ============================================================================
# test.mk : bank pipeline and tile port testbench
# ============================================================================

SMEM_TB_DIR := $(BUILD)/smem/tb

.PHONY: build-smem test-smem
build-smem: $(SMEM_TB_DIR)/nk_smem_tb

test-smem: build-smem
	@rm -rf $(COVER_UNIT)/smem && mkdir -p $(COVER_UNIT)/smem
	$(SMEM_TB_DIR)/nk_smem_tb $(call cover_file,smem,nk_smem_tb)

$(SMEM_TB_DIR)/nk_smem_tb: dv/unit/smem/nk_smem_tb.f rtl/nk_smem.f $(wildcard dv/unit/smem/*.sv dv/sva/smem/*.sv rtl/smem/*.v rtl/common/*.v rtl/include/*.vh) \
                            $(COVER_DEPS)
	@mkdir -p $(SMEM_TB_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps --top-module nk_smem_tb \
	  -Mdir $(SMEM_TB_DIR) -o nk_smem_tb -j $(JOBS) -f rtl/sim.f -f dv/unit/smem/nk_smem_tb.f $(COVER_FLAGS)

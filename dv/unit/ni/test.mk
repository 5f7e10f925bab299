# ============================================================================
# test.mk : nk_ni loopback test
# ============================================================================

NI_BUILD := $(BUILD)/ni
NI_DV    := dv/sva/ni/nk_ni_chk.sv dv/sva/ni/nk_ni_home_chk.sv dv/sva/ni/nk_ni_hrsp_chk.sv \
            dv/sva/ni/nk_ni_bind.sv \
            dv/unit/ni/nk_ni_tb.sv

.PHONY: build-ni test-ni
build-ni: $(NI_BUILD)/nk_ni_tb

test-ni: build-ni
	@rm -rf $(COVER_UNIT)/ni && mkdir -p $(COVER_UNIT)/ni
	$(NI_BUILD)/nk_ni_tb $(call cover_file,ni,nk_ni_tb)

$(NI_BUILD)/nk_ni_tb: $(NI_DV) rtl/nk_ni.f $(wildcard rtl/ni/*.v rtl/common/*.v rtl/include/*.vh) $(COVER_DEPS)
	@mkdir -p $(NI_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module nk_ni_tb -f rtl/sim.f -f rtl/nk_ni.f $(NI_DV) $(COVER_FLAGS) \
	  --Mdir $(NI_BUILD)/obj -o ../nk_ni_tb

# ============================================================================
# test.mk : core harness tests, included by the top Makefile
# ============================================================================

CORE_DIR   := dv/unit/core
CORE_OUT   := $(BUILD)/core
CORE_SIM   := $(CORE_OUT)/obj/nk_core_tb
CORE_PROGS := $(basename $(notdir $(wildcard $(CORE_DIR)/tests/t_*.S))) kernel
CORE_GCC   := riscv64-unknown-elf-gcc -mabi=lp64 -mcmodel=medany -mno-relax -nostdlib \
              -nostartfiles -ffreestanding -I$(CORE_DIR)/tests
CORE_ARCH  := -march=rv64ima_zicsr_zifencei_zve64x

.PHONY: build-core test-core
build-core: $(CORE_SIM)

test-core: $(CORE_SIM) $(foreach p,$(CORE_PROGS),$(foreach l,tile dram,$(CORE_OUT)/tests/$(p).$(l).elf \
             $(CORE_OUT)/tests/$(p).$(l).hex))
	@rm -rf $(COVER_UNIT)/core && mkdir -p $(COVER_UNIT)/core
	NK_COVER_DIR=$(COVER_UNIT)/core $(CORE_DIR)/run_core.sh $(CORE_OUT)

$(CORE_SIM): $(CORE_DIR)/nk_core_tb.f rtl/nk_core.f $(wildcard rtl/common/*.v rtl/core/*.v rtl/include/*.vh dv/sva/core/*.sv $(CORE_DIR)/*.sv) \
             $(COVER_DEPS)
	@mkdir -p $(CORE_OUT)/obj
	$(VERILATOR) --binary --assert --timing -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	  --top-module nk_core_tb -f rtl/sim.f -f $(CORE_DIR)/nk_core_tb.f -Mdir $(CORE_OUT)/obj -o nk_core_tb \
	  $(COVER_FLAGS)

$(CORE_OUT)/tests/%.hex: $(CORE_OUT)/tests/%.elf $(CORE_DIR)/elf2hex.py
	python3 $(CORE_DIR)/elf2hex.py $< $@

$(CORE_OUT)/tests/t_%.tile.elf $(CORE_OUT)/tests/t_%.dram.elf: $(CORE_DIR)/tests/t_%.S $(CORE_DIR)/tests/nk_test.h
	@mkdir -p $(@D)
	$(CORE_GCC) $(CORE_ARCH) -T $(CORE_DIR)/tests/link_tile.ld -o $(CORE_OUT)/tests/t_$*.tile.elf $<
	$(CORE_GCC) $(CORE_ARCH) -T $(CORE_DIR)/tests/link_dram.ld -o $(CORE_OUT)/tests/t_$*.dram.elf $<

# The C workload's checksum is taken from QEMU user mode and compiled into
# the bare-metal build, which compares its own result against it.
$(CORE_OUT)/tests/kernel.expect: $(CORE_DIR)/tests/kernel.c
	@mkdir -p $(@D)
	$(CORE_GCC) -O2 -march=rv64ima_zicsr -static -DNK_QEMU -o $(CORE_OUT)/tests/kernel.qemu.elf $< -lgcc
	qemu-riscv64 $(CORE_OUT)/tests/kernel.qemu.elf > $@

$(CORE_OUT)/tests/kernel.tile.elf $(CORE_OUT)/tests/kernel.dram.elf: $(CORE_DIR)/tests/kernel.c \
    $(CORE_DIR)/tests/kernel_start.S $(CORE_OUT)/tests/kernel.expect
	$(CORE_GCC) -O2 -march=rv64ima_zicsr -DEXPECTED=$$(cat $(CORE_OUT)/tests/kernel.expect) \
	  -T $(CORE_DIR)/tests/link_tile.ld -o $(CORE_OUT)/tests/kernel.tile.elf \
	  $(CORE_DIR)/tests/kernel_start.S $< -lgcc
	$(CORE_GCC) -O2 -march=rv64ima_zicsr -DEXPECTED=$$(cat $(CORE_OUT)/tests/kernel.expect) \
	  -T $(CORE_DIR)/tests/link_dram.ld -o $(CORE_OUT)/tests/kernel.dram.elf \
	  $(CORE_DIR)/tests/kernel_start.S $< -lgcc

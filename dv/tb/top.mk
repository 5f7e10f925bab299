# ============================================================================
# top.mk : test programs, reference model and the cluster testbench
# ============================================================================

TOP_BUILD   := $(BUILD)/top
TOP_SW      := $(TOP_BUILD)/sw
MODEL_BUILD := $(BUILD)/model
TOP_CASES   := dv/tests/cases

RV_CC       ?= riscv64-unknown-elf-gcc
RV_FLAGS    := -march=rv64ima_zicsr_zifencei_zve64x_zvl512b -mabi=lp64 -mcmodel=medany \
               -static -nostdlib -nostartfiles -ffreestanding -O2 -g \
               -Idv/sw -Isw/include -T dv/sw/nk_link.ld -Wl,--no-warn-rwx-segments
RV_DEPS     := dv/sw/nk_crt0.S dv/sw/nk_test.h dv/sw/nk_vec_test.h dv/sw/nk_link.ld sw/include/nk_regs.h

# ---------------------------------------------------------------- programs
TOP_ASM     := $(patsubst $(TOP_CASES)/%.S,%,$(wildcard $(TOP_CASES)/*.S))
TOP_C       := $(patsubst $(TOP_CASES)/%.c,%,$(wildcard $(TOP_CASES)/*.c))
TOP_RANDOM  := $(addprefix random_,$(shell awk '!/^#/ && NF {print $$1}' $(TOP_CASES)/random_seeds.txt))
TOP_PROGS   := $(sort $(TOP_ASM) $(TOP_C) $(TOP_RANDOM))
TOP_ELFS    := $(addprefix $(TOP_SW)/,$(addsuffix .elf,$(TOP_PROGS)))

$(TOP_SW)/%.elf: $(TOP_CASES)/%.S $(RV_DEPS)
	@mkdir -p $(@D)
	$(RV_CC) $(RV_FLAGS) -o $@ dv/sw/nk_crt0.S $<

$(TOP_SW)/%.elf: $(TOP_CASES)/%.c $(RV_DEPS)
	@mkdir -p $(@D)
	$(RV_CC) $(RV_FLAGS) -o $@ dv/sw/nk_crt0.S $<

$(TOP_SW)/random_%.S: $(TOP_CASES)/nk_randgen.py $(TOP_CASES)/random_seeds.txt
	@mkdir -p $(@D)
	python3 $(TOP_CASES)/nk_randgen.py $(TOP_CASES)/random_seeds.txt $* $@

$(TOP_SW)/random_%.elf: $(TOP_SW)/random_%.S $(RV_DEPS)
	$(RV_CC) $(RV_FLAGS) -o $@ dv/sw/nk_crt0.S $<

# keep the generated streams for reading after a failure
.SECONDARY: $(addprefix $(TOP_SW)/,$(addsuffix .S,$(TOP_RANDOM)))

# ---------------------------------------------------------------- reference model
MODEL_SRC   := $(wildcard dv/model/*.c)
MODEL_ISS   := dv/model/nk_iss.c dv/model/nk_bankemu.c dv/model/nk_cosim_check.c
MODEL_LIB   := $(filter-out $(MODEL_ISS),$(MODEL_SRC))

MODEL_CC    := cc -std=c99 -O2 -Wall -Wextra -Werror

$(MODEL_BUILD)/nk_iss: $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(MODEL_CC) -o $@ $(MODEL_SRC)

# The testbench links the model as a C library, since Verilator would build
# C sources as C++.
$(MODEL_BUILD)/libnkmodel.a: $(MODEL_LIB) dv/model/nk_model.h
	@mkdir -p $(MODEL_BUILD)/lib
	cd $(MODEL_BUILD)/lib && $(MODEL_CC) -c $(addprefix $(CURDIR)/,$(MODEL_LIB))
	ar rcs $@ $(MODEL_BUILD)/lib/*.o

# ---------------------------------------------------------------- cluster testbench
# One Verilator build serves every program. Registers that reset leaves
# alone start from random values chosen at run time (+verilator+rand+reset+2).
TOP_SIM     := $(if $(and $(wildcard rtl/top/nk_cluster.v),$(wildcard rtl/nk_cluster.f)),$(TOP_BUILD)/obj/Vnk_tb_top,)
TOP_SVA     := $(wildcard dv/sva/*/*.sv)
TOP_CFLAGS  ?= -O1
TOP_DEPS    := $(wildcard rtl/*/*.v rtl/include/*.vh rtl/*.f rtl/units/*.f dv/tb/*.sv dv/tb/*.svh) \
               dv/tb/nk_tb.f dv/tb/nk_tb_hier.vlt $(TOP_SVA) $(MODEL_BUILD)/libnkmodel.a

# The same rule makes the shared build and the instrumented one of
# dv/cover/cluster.mk, each with its own coverage switch (TOP_COVER).
# Instrumented, the code that runs once (construction and the registration
# of every coverage point) is compiled at -O0, because gcc takes over ten
# minutes at -O1 on the tile's coverage registration.
COVER_SIM   := $(if $(TOP_SIM),$(COVER_DIR)/top/obj/Vnk_tb_top,)
$(TOP_BUILD)/obj/Vnk_tb_top: TOP_COVER := $(COVER_TOP)
$(COVER_DIR)/top/obj/Vnk_tb_top: TOP_COVER := 1
top_cover    = $(filter 1,$(TOP_COVER))
top_main     = $(if $(top_cover),,--main)
top_cflags   = $(if $(top_cover),,-CFLAGS "$(TOP_CFLAGS)")
top_vflags   = $(if $(top_cover),$(COVER_TOP_FLAGS))
top_vfiles   = $(if $(top_cover),$(COVER_TOP_FILES) $(CURDIR)/$(COVER_TOP_MAIN))
top_opt      = $(if $(top_cover),OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)

$(TOP_BUILD)/obj/Vnk_tb_top: $(COVER_TOP_STAMP) $(if $(filter 1,$(COVER_TOP)),$(COVER_TOP_DEPS))
$(COVER_DIR)/top/obj/Vnk_tb_top: $(COVER_TOP_DEPS)

# Verilator's hierarchical makefile lists the tile's verilation under two
# targets and lets the top's build compile the tile library while the outer
# make compiles it too; under -j the two runs overwrite each other's files
# (seen as an invalid precompiled header). The build is therefore taken in
# steps: generate, verilate the tile alone, compile its library, then the rest.
# Verilator's link rule does not name the model library, so the old binary is
# removed first and a model change alone still reaches the cluster runs.
$(TOP_BUILD)/obj/Vnk_tb_top $(COVER_DIR)/top/obj/Vnk_tb_top: $(TOP_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe $(top_main) --hierarchical --timing --no-sched-zero-delay --assert -j $(JOBS) -Wno-fatal \
	  --top-module nk_tb_top --timescale 1ns/1ps $(top_cflags) dv/tb/nk_tb_hier.vlt $(top_vflags) \
	  --x-assign unique --x-initial unique -Mdir $(@D) -o Vnk_tb_top \
	  -f rtl/sim.f -f rtl/nk_cluster.f $(TOP_SVA) -f dv/tb/nk_tb.f $(top_vfiles) \
	  $(CURDIR)/$(MODEL_BUILD)/libnkmodel.a
	$(MAKE) -C $(@D) -f Vnk_tb_top_hier.mk -j1 $(top_opt) Vnk_tile/Vnk_tile.mk
	$(MAKE) -C $(@D) -f Vnk_tb_top_hier.mk -j$(JOBS) $(top_opt) Vnk_tile/libnk_tile.a
	$(MAKE) -C $(@D) -f Vnk_tb_top_hier.mk -j1 $(top_opt) Vnk_tb_top.mk
	rm -f $@
	$(MAKE) -C $(@D) -f Vnk_tb_top.mk -j$(JOBS) $(top_opt) Vnk_tb_top

# ---------------------------------------------------------------- runs
# Extra cluster runs: a reset in mid-traffic, a reset while AXI bursts are
# outstanding, and heavy AXI backpressure with long stalls. make test runs
# one program of each kind, and the release run every program of the lists.
TOP_RESET      := random_mem_harbor amo_share vec_chain_remote
TOP_AXI_RESET  := random_mem_harbor dram_share
TOP_AXI_STRESS := bus_error dram_block dram_share
CI_RESET       := random_mem_harbor
CI_AXI_RESET   := random_mem_harbor
CI_AXI_STRESS  := dram_block
SIM_JOBS       ?= $(JOBS)
TOP_KINDS      ?=
TOP_MAX_CYCLES ?= 150000

TOP_RUN = NK_JOBS=$(SIM_JOBS) NK_MAX_CYCLES=$(TOP_MAX_CYCLES) dv/tb/run_programs.sh

# make test passes in TOP_ELSEWHERE the programs whose cluster check another
# suite makes: those of cover-cluster and the long ones of test-top-long.
TOP_LONG       := $(shell awk '!/^\#/ && NF {print $$1}' $(TOP_CASES)/long_programs.txt)
TOP_ELSEWHERE  ?=

.PHONY: test-top test-top-reruns test-top-long test-cluster top-programs build-cluster
top-programs: $(TOP_ELFS) $(MODEL_BUILD)/nk_iss

build-cluster: $(TOP_SIM)

# test-top runs the programs on the model, against QEMU and, when the
# cluster RTL is present, on the cluster.
test-top: top-programs $(TOP_SIM)
	NK_KINDS="$(TOP_KINDS)" NK_RESET_PROGRAMS="$(CI_RESET)" NK_AXI_RESET_PROGRAMS="$(CI_AXI_RESET)" \
	  NK_AXI_STRESS_PROGRAMS="$(CI_AXI_STRESS)" NK_CLUSTER_ELSEWHERE="$(TOP_ELSEWHERE)" \
	  $(TOP_RUN) $(TOP_BUILD) $(MODEL_BUILD)/nk_iss "$(TOP_SIM)" $(TOP_PROGS)

# The release run's cluster checks of the long programs.
test-top-long: top-programs $(TOP_SIM)
	NK_KINDS=cluster NK_LOGS=$(TOP_BUILD)/log-long NK_LABEL=test-top-long \
	  $(TOP_RUN) $(TOP_BUILD) $(MODEL_BUILD)/nk_iss "$(TOP_SIM)" $(TOP_LONG)

# The release run's reruns of every listed program, in a log folder of their
# own so that they can run beside test-top.
test-top-reruns: top-programs $(TOP_SIM)
	NK_KINDS="reset axireset axistress" NK_RESET_PROGRAMS="$(TOP_RESET)" \
	  NK_AXI_RESET_PROGRAMS="$(TOP_AXI_RESET)" NK_AXI_STRESS_PROGRAMS="$(TOP_AXI_STRESS)" \
	  NK_LOGS=$(TOP_BUILD)/log-reruns NK_LABEL=test-top-reruns \
	  $(TOP_RUN) $(TOP_BUILD) $(MODEL_BUILD)/nk_iss "$(TOP_SIM)" \
	  $(sort $(TOP_RESET) $(TOP_AXI_RESET) $(TOP_AXI_STRESS))

test-cluster: test-top

# The ordering programs and streams on the model alone, with the order and
# cosim checks over ten seeds each, since both checks draw their bank timing
# from the seed. lrsc_window joins them for its LR/SC handshakes.
ORDER_PROGS := $(filter vec_ord_% fence_% random_vord_% vec_order_span vec_scalar_% vec_load_order lrsc_window,$(TOP_PROGS))
ORDER_SEEDS ?= 1 2 3 4 5 6 7 8 9 10

.PHONY: order-seeds
order-seeds: top-programs
	NK_KINDS="order cosim" NK_SEEDS="$(ORDER_SEEDS)" NK_LOGS=$(TOP_BUILD)/log-seeds NK_LABEL=order-seeds \
	  $(TOP_RUN) $(TOP_BUILD) $(MODEL_BUILD)/nk_iss "" $(ORDER_PROGS)

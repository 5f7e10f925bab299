# ============================================================================
# lhm.mk : lane health monitor runs on the cluster
# ============================================================================

LHM_CASES   := dv/tests/cases/lhm
LHM_GEN     := $(TOP_BUILD)/lhm_patterns
LHM_SW      := $(TOP_SW)/lhm
LHM_PROGS   := $(patsubst $(LHM_CASES)/%.S,%,$(wildcard $(LHM_CASES)/*.S))
LHM_ELFS    := $(addprefix $(LHM_SW)/,$(addsuffix .elf,$(LHM_PROGS)))
LHM_REPO    := $(LHM_GEN)/main.hex
LHM_EQUIV_PROGS ?= $(shell awk '!/^#/ && NF {print $$1}' $(LHM_CASES)/equiv_programs.txt)
LHM_RUN     := NK_JOBS=$(SIM_JOBS) NK_MAX_CYCLES=$(TOP_MAX_CYCLES) dv/tests/lhm_run.sh

# ---------------------------------------------------------------- patterns
# The main set is the committed image and the reload set its first three
# patterns, restamped by the image generator.
LHM_IMAGE   := sw/include/nk_lhm_patterns.h
LHM_SUBSET  := 3

$(LHM_GEN)/main.hex $(LHM_GEN)/main.inc: dv/tests/lhm_patterns.py $(LHM_IMAGE)
	python3 dv/tests/lhm_patterns.py main $(LHM_IMAGE) $(LHM_GEN)

$(LHM_GEN)/reload.h: dv/unit/lhm/lhm_patterns.py $(LHM_IMAGE)
	@mkdir -p $(@D)
	python3 dv/unit/lhm/lhm_patterns.py subset --image $(LHM_IMAGE) --count $(LHM_SUBSET) --out $@

$(LHM_GEN)/reload.hex $(LHM_GEN)/reload.inc: dv/tests/lhm_patterns.py $(LHM_GEN)/reload.h
	python3 dv/tests/lhm_patterns.py reload $(LHM_GEN)/reload.h $(LHM_GEN)

# ---------------------------------------------------------------- programs
$(LHM_ELFS): $(LHM_SW)/%.elf: $(LHM_CASES)/%.S $(RV_DEPS) dv/sw/nk_lhm_test.h $(LHM_GEN)/main.inc \
                 $(LHM_GEN)/reload.inc
	@mkdir -p $(@D)
	$(RV_CC) $(RV_FLAGS) -I$(LHM_GEN) -o $@ dv/sw/nk_crt0.S $<

.PHONY: lhm-programs lhm-top lhm-equiv lhm-equiv-all lhm-fir
lhm-programs: $(LHM_ELFS) $(LHM_REPO) $(TOP_ELFS)

# ---------------------------------------------------------------- runs
# lhm-top runs the scenarios of dv/tests/cases/lhm/scenarios.txt, and
# lhm-equiv runs the programs of equiv_programs.txt with the monitor at its
# most aggressive setting; both are part of make test. lhm-equiv-all takes
# every program, and lhm-fir measures the FIR rate lost to the monitor at its
# shortest interval; both belong to the release run.
LHM_ELSEWHERE ?=
lhm-top: lhm-programs $(TOP_SIM)
	NK_SCENARIOS_ELSEWHERE="$(LHM_ELSEWHERE)" $(LHM_RUN) scenarios $(TOP_BUILD) "$(TOP_SIM)" $(CURDIR)/$(LHM_REPO)

lhm-equiv: lhm-programs $(TOP_SIM)
	$(LHM_RUN) equiv $(TOP_BUILD) "$(TOP_SIM)" $(CURDIR)/$(LHM_REPO) $(LHM_EQUIV_PROGS)

lhm-equiv-all: lhm-programs $(TOP_SIM)
	$(LHM_RUN) equiv-all $(TOP_BUILD) "$(TOP_SIM)" $(CURDIR)/$(LHM_REPO) $(TOP_PROGS)

lhm-fir: lhm-programs $(TOP_SIM)
	$(LHM_RUN) fir $(TOP_BUILD) "$(TOP_SIM)" $(CURDIR)/$(LHM_REPO)

TEST_SUITES += lhm-top lhm-equiv

# ============================================================================
# vec_sweep.mk : sequencer hazard streams over many seeds, outside CI
# ============================================================================

SWEEP_BUILD      ?= $(BUILD)/vec-sweep
SWEEP_COUNT      ?= 50
SWEEP_FIRST      ?= 1
SWEEP_LENGTH     ?= 150
SWEEP_MAX_CYCLES ?= 40000
SWEEP_NUMBERS    := $(shell seq $(SWEEP_FIRST) $$(( $(SWEEP_FIRST) + $(SWEEP_COUNT) - 1 )))
SWEEP_PROGS      := $(foreach number,$(SWEEP_NUMBERS),random_vhaz_sweep_$(number) random_vhazx_sweep_$(number))

# the seed list is rewritten only when the sweep's settings change
$(SWEEP_BUILD)/seeds.txt: FORCE
	@mkdir -p $(@D)
	@for number in $(SWEEP_NUMBERS); do \
	  echo "vhaz_sweep_$$number $$number vhaz $(SWEEP_LENGTH)"; \
	  echo "vhazx_sweep_$$number $$number vhazx $(SWEEP_LENGTH)"; \
	done > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

$(SWEEP_BUILD)/sw/random_%.S: $(TOP_CASES)/nk_randgen.py $(SWEEP_BUILD)/seeds.txt
	@mkdir -p $(@D)
	python3 $(TOP_CASES)/nk_randgen.py $(SWEEP_BUILD)/seeds.txt $* $@

$(SWEEP_BUILD)/sw/random_%.elf: $(SWEEP_BUILD)/sw/random_%.S $(RV_DEPS)
	$(RV_CC) $(RV_FLAGS) -o $@ dv/sw/nk_crt0.S $<

.SECONDARY: $(addprefix $(SWEEP_BUILD)/sw/,$(addsuffix .S,$(SWEEP_PROGS)))
.PHONY: vec-sweep FORCE
FORCE:

# Each stream runs on the model and on the cluster, which compares every
# retirement and the final memory with the model. QEMU is left out, because
# the vhazx streams hold encodings that it treats differently.
vec-sweep: $(addprefix $(SWEEP_BUILD)/sw/,$(addsuffix .elf,$(SWEEP_PROGS))) $(MODEL_BUILD)/nk_iss $(TOP_SIM)
	@if [ -z "$(TOP_SIM)" ]; then echo "vec-sweep: no cluster build (rtl/nk_cluster.f)"; exit 1; fi
	NK_KINDS="iss cluster" NK_LOGS=$(SWEEP_BUILD)/log NK_LABEL=vec-sweep NK_JOBS=$(SIM_JOBS) \
	  NK_MAX_CYCLES=$(SWEEP_MAX_CYCLES) dv/tb/run_programs.sh $(SWEEP_BUILD) $(MODEL_BUILD)/nk_iss \
	  "$(TOP_SIM)" $(SWEEP_PROGS)

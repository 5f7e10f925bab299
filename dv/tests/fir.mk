# ============================================================================
# fir.mk : FIR kernel values on the model and MAC rate on the cluster
# ============================================================================

FIR_ELF     := $(TOP_SW)/fir.elf
FIR_LOGS    := $(TOP_BUILD)/fir

# the program includes the generated table
$(FIR_ELF): dv/tests/cases/fir_golden.inc

.PHONY: fir fir-model

# The model checks every hart's outputs against fir_golden.py; its mcycle
# counts instructions, so its figure is printed only for comparison.
fir-model: $(FIR_ELF) $(MODEL_BUILD)/nk_iss
	@mkdir -p $(FIR_LOGS)
	python3 dv/tests/fir_golden.py --check dv/tests/cases/fir_golden.inc
	$(MODEL_BUILD)/nk_iss --log $(FIR_LOGS)/model.log $(FIR_ELF)
	python3 dv/tests/fir_report.py model $(FIR_ELF) $(FIR_LOGS)/model.log

# The cluster run compares every retirement with the model and prints the
# MAC rate against the 80% target.
fir: fir-model $(TOP_SIM)
	@if [ -z "$(TOP_SIM)" ]; then echo "fir: no cluster build (rtl/nk_cluster.f)"; exit 1; fi
	$(TOP_SIM) +elf=$(FIR_ELF) +seed_name=fir +trace +verilator+rand+reset+2 \
	  +verilator+seed+1 > $(FIR_LOGS)/cluster.log
	python3 dv/tests/fir_report.py cluster $(FIR_ELF) $(FIR_LOGS)/cluster.log

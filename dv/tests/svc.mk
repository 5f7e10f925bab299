# ============================================================================
# svc.mk : partition shares and victim latency on the model and the cluster
# ============================================================================

SVC_LOGS    := $(TOP_BUILD)/svc
SVC_RUNS    := share-bank:svc_share_bank share-axi:svc_share_axi share-flits:svc_share_bytes \
               latency:svc_latency latency:svc_latency_dram commit:part_commit_stores
SVC_ELFS    := $(addprefix $(TOP_SW)/,$(addsuffix .elf,$(foreach run,$(SVC_RUNS),$(lastword $(subst :, ,$(run))))))

# variants that are the same sources with a define
$(TOP_SW)/svc_share_axi.elf: dv/tests/cases/svc_share_bank.S
$(TOP_SW)/svc_latency_dram.elf: dv/tests/cases/svc_latency.S
$(TOP_SW)/part_commit_posted.elf: dv/tests/cases/part_commit_stores.S
$(TOP_SW)/part_axi_ids_spread.elf: dv/tests/cases/part_axi_ids.S
$(TOP_SW)/part_axi_ids_even.elf: dv/tests/cases/part_axi_ids.S

.PHONY: svc svc-model

# The model checks that the programs run and that every figure reaches the
# log; its mcycle counts instructions, so its figures are not measurements.
svc-model: $(SVC_ELFS) $(MODEL_BUILD)/nk_iss
	@mkdir -p $(SVC_LOGS)
	@status=0; for run in $(SVC_RUNS); do \
	  kind=$${run%%:*}; prog=$${run##*:}; \
	  $(MODEL_BUILD)/nk_iss --log $(SVC_LOGS)/$$prog.model.log $(TOP_SW)/$$prog.elf || status=1; \
	  python3 dv/tests/svc_report.py $$kind model $(TOP_SW)/$$prog.elf \
	    $(SVC_LOGS)/$$prog.model.log || status=1; \
	done; exit $$status

# The cluster runs compare every retirement with the model and measure the
# shares and the latency ratio against their targets. The shares of the bank
# and byte store scenarios are counted from the bank log of tile 5.
svc: svc-model $(TOP_SIM)
	@if [ -z "$(TOP_SIM)" ]; then echo "svc: no cluster build (rtl/nk_cluster.f)"; exit 1; fi
	@status=0; for run in $(SVC_RUNS); do \
	  kind=$${run%%:*}; prog=$${run##*:}; extra=""; \
	  case $$kind in share-bank|share-flits) extra=+bank_log ;; esac; \
	  $(TOP_SIM) +elf=$(TOP_SW)/$$prog.elf +seed_name=$$prog +trace $$extra +verilator+rand+reset+2 \
	    +verilator+seed+1 > $(SVC_LOGS)/$$prog.cluster.log || status=1; \
	  python3 dv/tests/svc_report.py $$kind cluster $(TOP_SW)/$$prog.elf \
	    $(SVC_LOGS)/$$prog.cluster.log || status=1; \
	done; exit $$status

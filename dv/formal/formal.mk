# ============================================================================
# formal.mk : SymbiYosys proofs of the router and bank arbiters
# ============================================================================

FORMAL_DIR := $(BUILD)/formal

.PHONY: formal formal-rtr formal-smem
formal:
	dv/formal/run_proofs.sh $(FORMAL_DIR) rtr smem

formal-rtr:
	dv/formal/run_proofs.sh $(FORMAL_DIR) rtr

formal-smem:
	dv/formal/run_proofs.sh $(FORMAL_DIR) smem

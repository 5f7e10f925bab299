# ============================================================================
# formal.mk : SymbiYosys proofs of the router, bank arbiter and commit
# ============================================================================

FORMAL_DIR := $(BUILD)/formal

.PHONY: formal formal-rtr formal-smem formal-part
formal:
	dv/formal/run_proofs.sh $(FORMAL_DIR) rtr smem part

formal-rtr:
	dv/formal/run_proofs.sh $(FORMAL_DIR) rtr

formal-smem:
	dv/formal/run_proofs.sh $(FORMAL_DIR) smem

formal-part:
	dv/formal/run_proofs.sh $(FORMAL_DIR) part

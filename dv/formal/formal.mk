# ============================================================================
# formal.mk : SymbiYosys proofs of the router, bank arbiter and commit
# ============================================================================

FORMAL_DIR := $(BUILD)/formal

.PHONY: formal formal-ci formal-rtr formal-smem formal-part
formal:
	dv/formal/run_proofs.sh $(FORMAL_DIR) rtr smem part

# The proofs marked for CI in proofs.txt, run by make test.
formal-ci:
	FORMAL_CI=1 dv/formal/run_proofs.sh $(FORMAL_DIR)/ci rtr smem part

TEST_SUITES += formal-ci

formal-rtr:
	dv/formal/run_proofs.sh $(FORMAL_DIR) rtr

formal-smem:
	dv/formal/run_proofs.sh $(FORMAL_DIR) smem

formal-part:
	dv/formal/run_proofs.sh $(FORMAL_DIR) part

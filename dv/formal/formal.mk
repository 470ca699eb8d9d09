# ============================================================================
# formal.mk : SymbiYosys proofs
# ============================================================================

FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 900

formal:
	bash dv/formal/run_proofs.sh $(abspath $(BUILD))/formal $(FORMAL_JOBS) $(FORMAL_TIMEOUT)

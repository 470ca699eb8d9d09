# ============================================================================
# formal.mk : SymbiYosys proofs
# ============================================================================

FORMAL_JOBS    ?= 2

# Wall-time limit of one proof. The bridge proof needs about 190 s of one core,
# and at low priority beside the model builds of CI it took more than 900 s.
FORMAL_TIMEOUT ?= 2400

# The proofs hold one memory share for the whole run. Four proofs side by
# side peaked at 0.4 GB.
MEMORY_FORMAL  := $(shell awk 'BEGIN { print 0.15 * $(FORMAL_JOBS) }')

formal:
	$(BUDGET) $(MEMORY_FORMAL) bash dv/formal/run_proofs.sh $(abspath $(BUILD))/formal $(FORMAL_JOBS) $(FORMAL_TIMEOUT)

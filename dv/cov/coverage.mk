# ============================================================================
# coverage.mk : merged RTL coverage and test plan cover points
# ============================================================================

COV_DIR   := $(BUILD)/cov
COV_TESTS  = $(TOP_SIM_TESTS) $(addprefix unit-,$(UNIT_TESTS))
COV_DATA   = $(foreach test,$(TOP_SIM_TESTS),$(BUILD)/top/$(test:top-%=%)/coverage.dat) \
             $(foreach test,$(UNIT_TESTS),$(BUILD)/unit/$(test)/coverage.dat)

.PHONY: coverage

# Tests without coverage data newer than their model run first. A test that
# fails leaves no data, and the missing file fails the target.
coverage:
	@test "$(COVERAGE)" = 1 || { echo "coverage needs COVERAGE=1 models"; exit 1; }
	-JOBS=$(JOBS) bash scripts/run_tests.sh --missing-coverage $(COV_TESTS)
	@mkdir -p $(COV_DIR)
	@missing=0; for data in $(COV_DATA); do \
	  test -f $$data || { echo "FAIL coverage data $$data missing"; missing=1; }; \
	done; [ $$missing -eq 0 ]
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA)
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	rm -rf $(COV_DIR)/annotate
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat \
	  > /dev/null
	$(PYTHON) dv/cov/coverage.py $(COV_DIR)/merged.dat --uncovered $(COV_DIR)/uncovered.txt \
	  | tee $(COV_DIR)/report.txt; exit $${PIPESTATUS[0]}

# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL      := /bin/bash
JOBS       ?= $(shell nproc)
BUILD      ?= build
SEED       ?= 1
VERILATOR  ?= verilator
PYTHON     ?= python3

COMMON_F   := rtl/common/common.f
TOP_F      := rtl/dbk_top.f

SIM_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -j $(JOBS) \
              -CFLAGS -O1 --output-split 20000
RUN_FLAGS  := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f)))))

.PHONY: all lint test elab coverage formal mutants regmap-check clean FORCE \
        $(addprefix unit-,$(UNIT_TESTS))

all: lint test elab

# ----------------------------------------------------------------------------
# Unit tests: dv/unit/<name>/tb.f with top module tb_<name>
# ----------------------------------------------------------------------------
$(BUILD)/unit/%/Vtb: dv/unit/%/tb.f FORCE
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -f $(COMMON_F) -f $< \
	  --top-module tb_$* -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

$(addprefix unit-,$(UNIT_TESTS)): unit-%: $(BUILD)/unit/%/Vtb
	cd $(BUILD)/unit/$* && ./Vtb $(RUN_FLAGS) > sim.log 2>&1; rc=$$?; \
	  tail -5 sim.log; grep -q "^TEST PASSED" sim.log && [ $$rc -eq 0 ]

FORCE:

# ----------------------------------------------------------------------------
# Top-level tests
# ----------------------------------------------------------------------------
-include dv/top/top.mk

# ----------------------------------------------------------------------------
# Synthesis and static timing (outside CI)
# ----------------------------------------------------------------------------
-include syn/synth.mk

# ----------------------------------------------------------------------------
# Coverage, formal proofs, parameter sweeps and layout
# ----------------------------------------------------------------------------
-include dv/cov/coverage.mk
-include dv/formal/formal.mk
-include dv/sweep/sweep.mk
-include syn/pnr/pnr.mk

# ----------------------------------------------------------------------------
# Register map agreement between the SV package and the C header
# ----------------------------------------------------------------------------
regmap-check:
	$(PYTHON) scripts/check_regmap.py

# ----------------------------------------------------------------------------
# Aggregate targets
# ----------------------------------------------------------------------------
test:
	bash scripts/run_tests.sh regmap-check $(addprefix unit-,$(UNIT_TESTS)) $(TOP_TESTS)

lint:
	bash scripts/lint.sh

elab:
	bash scripts/elab.sh default && bash scripts/elab.sh small

mutants:
	$(PYTHON) scripts/mutants.py run

clean:
	rm -rf $(BUILD)

# ============================================================================
# sweep.mk : lint, elab and top-level test of each swept build
# ============================================================================

SWEEP_BUILDS := $(shell bash -c 'source scripts/builds.sh && echo $${SWEEP_BUILDS[@]}')
SWEEP_TEST   := small
SWEEP_DIR    := $(BUILD)/sweep

# Each swept model runs one short test, so it is built without optimization
# (the testbench's main process alone takes gcc about eight minutes at -O1)
# and without coverage, which no report reads.
SWEEP_OPT    := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# The share of a swept model covers the largest, 12 x 24, which peaked at
# 1.6 GB
MEMORY_sweep := 2

# The halo tower collector writes towers.log for +tower_log. Its cover
# properties compile to nothing without --coverage-user.
SWEEP_TB_FILES := dv/cov/dbk_cov_pkg.sv dv/cov/dbk_cov_towers.sv dv/cov/dbk_cov_halo.sv \
                  dv/cov/dbk_cov_halo_bind.sv

sweep_defines = $(shell bash -c 'source scripts/builds.sh && build_defines $(1)')

# make test builds these models with the others and runs small on each
$(foreach build,$(SWEEP_BUILDS),$(eval MODEL_sweep-top-$(build) := $(SWEEP_DIR)/$(build)/Vtb_top))

# Further tests of make test on the swept models, as build:test
SWEEP_EXTRA_TESTS   := e8p20w7n12:align_faults e12p12w9n16:esums_clamp_small \
                       e8p28w9n8:relock_verify e12p24w7n13:spy_crc_lane \
                       e12p12w9n16:lanes e12p24w7n13:corners
SWEEP_EXTRA_TARGETS := $(addprefix sweep-top-,$(subst :,-,$(SWEEP_EXTRA_TESTS)))

.PHONY: sweep sweep-lint sweep-elab sweep-test $(addprefix sweep-,$(SWEEP_BUILDS)) \
        $(addprefix sweep-lint-,$(SWEEP_BUILDS)) $(addprefix sweep-elab-,$(SWEEP_BUILDS)) \
        $(addprefix sweep-top-,$(SWEEP_BUILDS)) $(SWEEP_EXTRA_TARGETS)

# ----------------------------------------------------------------------------
# Aggregate targets
# ----------------------------------------------------------------------------
sweep:
	bash dv/sweep/run_sweep.sh $(SWEEP_BUILDS)

sweep-lint: $(addprefix sweep-lint-,$(SWEEP_BUILDS))
sweep-elab: $(addprefix sweep-elab-,$(SWEEP_BUILDS))
sweep-test: $(addprefix sweep-top-,$(SWEEP_BUILDS)) $(SWEEP_EXTRA_TARGETS)

$(addprefix sweep-,$(SWEEP_BUILDS)): sweep-%: sweep-lint-% sweep-elab-% sweep-top-%

# ----------------------------------------------------------------------------
# Lint and elab of one build
# ----------------------------------------------------------------------------
$(addprefix sweep-lint-,$(SWEEP_BUILDS)): sweep-lint-%:
	bash scripts/lint.sh $*

$(addprefix sweep-elab-,$(SWEEP_BUILDS)): sweep-elab-%:
	bash scripts/elab.sh $*

# ----------------------------------------------------------------------------
# Top-level testbench of one build, random smoke test against the model
# ----------------------------------------------------------------------------
$(SWEEP_DIR)/%/Vtb_top: $(TOP_SOURCES) $(MODEL_STAMP)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	$(BUDGET) $(call model_memory,sweep) $(VERILATOR) $(SIM_FLAGS) $(SWEEP_OPT) -j $(MODEL_JOBS) --timescale 1ps/1ps $(call sweep_defines,$*) -f $(TOP_F) -f $(TOP_TB_F) -f $(TOP_CHECK_F) \
	  $(SWEEP_TB_FILES) --top-module tb_top -Mdir $(@D) -o Vtb_top > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "compile_seconds $$(( $$(date +%s) - start ))" > $(@D)/compile_time.txt

# A test takes the run arguments that top.mk gives it
sweep_args = $(TOP_ARGS_$(1))

# The random test of every build must report taus, so the tau finder of each
# swept size is compared with the model on real objects
SWEEP_CHECK_ARGS := --taus-min 1

# Arguments: build, test, run folder, checker options
define SWEEP_RUN
	@test -x $(SWEEP_DIR)/$(1)/Vtb_top || { echo "model $(SWEEP_DIR)/$(1)/Vtb_top missing"; exit 1; }
	@mkdir -p $(3)
	@rm -f $(addprefix $(3)/,$(TOP_LOGS))
	@start=$$(date +%s); \
	$(SWEEP_DIR)/$(1)/Vtb_top $(RUN_FLAGS) +test=$(2) +outdir=$(3) +seed=$(SEED) \
	  $(call sweep_args,$(2)) > $(3)/sim.log 2>&1; rc=$$?; \
	echo "run_seconds $$(( $$(date +%s) - start ))" > $(3)/run_time.txt; \
	tail -5 $(3)/sim.log; \
	grep -q "^TEST PASSED" $(3)/sim.log && [ $$rc -eq 0 ]
	@test -f $(TOP_CHECKER) || { echo "$(TOP_CHECKER) missing, model check cannot run"; exit 1; }
	$(PYTHON) $(TOP_CHECKER) $(3) $(4)
endef

$(addprefix sweep-top-,$(SWEEP_BUILDS)): sweep-top-%: $(if $(RUN_ONLY),,$(SWEEP_DIR)/%/Vtb_top)
	$(call SWEEP_RUN,$*,$(SWEEP_TEST),$(SWEEP_DIR)/$*/run,$(SWEEP_CHECK_ARGS))

# A further test runs in a folder of its own, so make test can run it beside small
define SWEEP_EXTRA_RULE
MODEL_sweep-top-$(1)-$(2) := $(SWEEP_DIR)/$(1)/Vtb_top
sweep-top-$(1)-$(2): $(if $(RUN_ONLY),,$(SWEEP_DIR)/$(1)/Vtb_top)
	$$(call SWEEP_RUN,$(1),$(2),$(SWEEP_DIR)/$(1)/$(2))
endef

$(foreach pair,$(SWEEP_EXTRA_TESTS),$(eval $(call SWEEP_EXTRA_RULE,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair))))))

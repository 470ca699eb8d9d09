# ============================================================================
# pnr.mk : layout of the small build, block by block
# ============================================================================

PNR_DIR    ?= $(BUILD)/pnr
PNR_BUILD  ?= small
PNR_CORES  ?= 4
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk

# Units below the whole-layout limit first, then the repeated sub-blocks of
# the units that stay above it at every build
PNR_UNITS  := dbk_readout dbk_spy dbk_tower_stream dbk_ctrl dbk_out_fmt \
              dbk_pileup dbk_esums dbk_sorter_eg dbk_sorter_jet
PNR_PARTS  := dbk_lane_rx dbk_tower_cal_layer dbk_jet_seed dbk_jet_sum
PNR_BLOCKS ?= $(PNR_UNITS) $(PNR_PARTS)

.PHONY: pnr pnr-summary $(addprefix pnr-,$(PNR_UNITS) $(PNR_PARTS))

# ----------------------------------------------------------------------------
# One block, in its own flow folder
# ----------------------------------------------------------------------------
# The flow folder records the commit that it was laid out from, with a plus
# sign when the work tree differed from it.
$(addprefix pnr-,$(PNR_UNITS) $(PNR_PARTS)): pnr-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must name the OpenROAD flow folder))
	@mkdir -p $(PNR_DIR)/$*
	@echo "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn || echo +)" \
	  > $(PNR_DIR)/$*/commit.txt
	cd $(PNR_DIR)/$* && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DBK_BLOCK=$* DBK_BUILD=$(PNR_BUILD) \
	  NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(PNR_DIR))/$* \
	  > $(abspath $(PNR_DIR))/$*/flow.log 2>&1 \
	  || { tail -20 $(abspath $(PNR_DIR))/$*/flow.log; exit 1; }

# ----------------------------------------------------------------------------
# Every block, one at a time, then the summary
# ----------------------------------------------------------------------------
pnr:
	status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-$$block || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-summary || status=1; \
	exit $$status

pnr-summary:
	$(PYTHON) syn/pnr/summary.py $(PNR_DIR) $(PNR_BUILD) $(PNR_BLOCKS)

# ----------------------------------------------------------------------------
# Gate-level checks
# ----------------------------------------------------------------------------
-include dv/gate/gate.mk

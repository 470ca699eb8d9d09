# ============================================================================
# pnr.mk : layout of the small build, block by block
# ============================================================================

PNR_DIR    ?= $(BUILD)/pnr
PNR_BUILD  ?= small
PNR_CORES  ?= 4
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk

# Units below the whole-layout limit first, then the sub-blocks of the units
# that stay above it at every build, one instance each
PNR_UNITS  := dbk_readout dbk_spy dbk_tower_stream dbk_ctrl dbk_out_fmt \
              dbk_pileup dbk_esums dbk_sorter_eg dbk_sorter_jet dbk_top_glue
PNR_PARTS  := dbk_link_select dbk_lane_rx dbk_link_align dbk_link_rx_regs \
              dbk_tower_cal_ctrl dbk_tower_cal_select dbk_tower_cal_layer \
              dbk_tower_cal_assemble dbk_tower_cal_port dbk_tower_cal_bank \
              dbk_egamma_row dbk_egamma_window dbk_egamma_maxima \
              dbk_egamma_sums dbk_egamma_tile dbk_egamma_cut \
              dbk_jet_feed dbk_jet_seed_frame dbk_jet_seed_vmax \
              dbk_jet_seed_hmax dbk_jet_seed_flag dbk_jet_sum \
              dbk_jet_batch dbk_jet_tile dbk_jet_cand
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

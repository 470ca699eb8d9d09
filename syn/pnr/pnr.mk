# ============================================================================
# pnr.mk : layout of the small build, block by block
# ============================================================================

PNR_DIR    ?= $(BUILD)/pnr
PNR_BUILD  ?= small
PNR_CORES  ?= 4
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk

# Units below the whole-layout limit first, then one instance each of the
# sub-blocks of the units that stay above it at every build, and of the readout,
# whose macros need a die too large for one router run
PNR_UNITS  := dbk_spy dbk_tower_stream dbk_ctrl dbk_out_fmt \
              dbk_pileup dbk_esums dbk_sorter_eg dbk_sorter_jet dbk_top_glue
PNR_PARTS  := dbk_link_select dbk_lane_rx dbk_link_align dbk_link_rx_regs \
              dbk_tower_cal_ctrl dbk_tower_cal_select dbk_tower_cal_layer \
              dbk_tower_cal_assemble dbk_tower_cal_port dbk_tower_cal_bank \
              dbk_egamma_row dbk_egamma_window dbk_egamma_maxima \
              dbk_egamma_sums dbk_egamma_tile dbk_egamma_cut \
              dbk_tau_row dbk_tau_window dbk_tau_maxima \
              dbk_tau_sums dbk_tau_tile dbk_tau_cut \
              dbk_jet_feed dbk_jet_seed_frame dbk_jet_seed_vmax \
              dbk_jet_seed_hmax dbk_jet_seed_flag dbk_jet_sum \
              dbk_jet_batch dbk_jet_tile dbk_jet_cand \
              dbk_readout_regs dbk_readout_ser dbk_readout_copy dbk_readout_buffer \
              dbk_readout_derand
PNR_BLOCKS ?= $(PNR_UNITS) $(PNR_PARTS)

.PHONY: pnr pnr-summary $(addprefix pnr-,$(PNR_UNITS) $(PNR_PARTS))

# ----------------------------------------------------------------------------
# One block, in its own flow folder
# ----------------------------------------------------------------------------
# A run records the commit, the layout-input fingerprint and the tool versions
# before the flow starts, and writes its row into PNR_RESULTS when it ends. A
# row must describe a commit, so a tree with uncommitted changes to a layout
# input is refused.
PNR_RESULTS := syn/pnr/layouts.tsv
PNR_INPUTS  := rtl scripts/builds.sh syn/constraints.sdc syn/pnr/config.mk syn/pnr/fingerprint.py \
               $(wildcard syn/pnr/*.tcl)

$(addprefix pnr-,$(PNR_UNITS) $(PNR_PARTS)): pnr-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must name the OpenROAD flow folder))
	@changed=$$(git status --porcelain -- $(PNR_INPUTS)); \
	  if [ -n "$$changed" ]; then \
	    echo "pnr-$*: layout inputs differ from commit $$(git rev-parse --short HEAD):"; \
	    echo "$$changed"; exit 1; \
	  fi
	$(PYTHON) syn/pnr/summary.py start $(PNR_DIR) $(PNR_BUILD) $* $(if $(PNR_KEEP),$(PNR_KEPT))
	cd $(PNR_DIR)/$* && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DBK_BLOCK=$* DBK_BUILD=$(PNR_BUILD) \
	  NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(PNR_DIR))/$* \
	  > $(abspath $(PNR_DIR))/$*/flow.log 2>&1 \
	  || { tail -20 $(abspath $(PNR_DIR))/$*/flow.log; exit 1; }
	$(PYTHON) syn/pnr/summary.py record $(PNR_DIR) $(PNR_BUILD) $* $(PNR_RESULTS)

# ----------------------------------------------------------------------------
# Every block whose row does not stand for the tree, then the check
# ----------------------------------------------------------------------------
# A row stands for the tree when its layout passed and its fingerprint equals
# the tree's, so make pnr lays out only the blocks whose inputs have changed
# since their row was written. The fingerprints of the tree are kept in a
# file for the layouts and the closing check, which take them while the
# layout inputs are unchanged.
PNR_KEPT := --keep $(PNR_DIR)/fingerprints.json --inputs "$(PNR_INPUTS)"

pnr:
	status=0; \
	blocks=$$($(PYTHON) syn/pnr/summary.py stale $(PNR_BUILD) $(PNR_RESULTS) $(PNR_BLOCKS) \
	  --jobs $(JOBS) $(PNR_KEPT)) || exit 1; \
	for block in $$blocks; do \
	  $(MAKE) --no-print-directory pnr-$$block PNR_KEEP=1 || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-summary PNR_KEEP=1 || status=1; \
	exit $$status

pnr-summary:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must name the OpenROAD flow folder))
	$(PYTHON) syn/pnr/summary.py check $(PNR_BUILD) $(PNR_RESULTS) $(PNR_BLOCKS) --jobs $(JOBS) \
	  $(if $(PNR_KEEP),$(PNR_KEPT))

# ----------------------------------------------------------------------------
# Gate-level checks
# ----------------------------------------------------------------------------
-include dv/gate/gate.mk

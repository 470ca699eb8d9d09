# ============================================================================
# synth.mk : synthesis and static timing targets
# ============================================================================

PYTHON      ?= python3
YOSYS       ?= yosys
STA         ?= sta
SYN_DIR     ?= $(BUILD)/syn
SYN_CONFIG  ?= default
SYN_JOBS    ?= 2
UNIT        ?=
TIMED       := /usr/bin/time -v -o

.PHONY: synth synth-small synth-unit

# ----------------------------------------------------------------------------
# Units of dbk_top as instance:module
# ----------------------------------------------------------------------------
SYN_UNITS := u_tower_cal:dbk_tower_cal   \
             u_egamma:dbk_egamma         \
             u_tau:dbk_egamma            \
             u_jet:dbk_jet               \
             u_link_rx:dbk_link_rx       \
             u_eg_sorter:dbk_sorter      \
             u_tau_sorter:dbk_sorter     \
             u_jet_sorter:dbk_sorter     \
             u_esums:dbk_esums           \
             u_tower_stream:dbk_tower_stream \
             u_pileup:dbk_pileup         \
             u_readout:dbk_readout       \
             u_spy:dbk_spy               \
             u_out_fmt:dbk_out_fmt       \
             u_ctrl:dbk_ctrl             \
             u_glue:dbk_top_glue

SYN_INSTS   := $(foreach u,$(SYN_UNITS),$(word 1,$(subst :, ,$(u))))
syn_module   = $(word 2,$(subst :, ,$(filter $(1):%,$(SYN_UNITS))))
syn_rtl      = $(wildcard rtl/common/*.sv rtl/common/*.svh rtl/top/*.sv \
                 rtl/$(patsubst dbk_%,%,$(call syn_module,$(1)))/*.sv)
SYN_ALL_RTL := $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f rtl/*/*.f)

# ----------------------------------------------------------------------------
# Rules of one build
# ----------------------------------------------------------------------------
# The whole design is elaborated once. Each unit is then synthesized from that
# elaboration as its own netlist, dbk_top is synthesized with the units as
# black boxes, and OpenSTA links all netlists and times them as one design.
# A unit netlist depends on its own RTL only, so a change elsewhere does not
# start it again. Every step records its run time and peak memory.
# $(1) build from scripts/builds.sh
define syn_build
$(SYN_DIR)/$(1)/design.il: $(SYN_ALL_RTL) syn/synth.tcl
	@mkdir -p $$(@D)
	source scripts/builds.sh && \
	  SYN_DEFINES="$$$$(build_defines $(1) | sed 's/+define+/-D /g')" \
	  SYN_STEP=elab SYN_OUT=$$(@D) TMPDIR=/tmp \
	  $(TIMED) $$(@D)/time_elab.txt $(YOSYS) -q -l $$(@D)/elab.log -c syn/synth.tcl \
	  > /dev/null || { tail -20 $$(@D)/elab.log; exit 1; }

$(foreach inst,$(SYN_INSTS),$(eval $(call syn_unit,$(1),$(inst))))

$(SYN_DIR)/$(1)/top/netlist.v: $(SYN_DIR)/$(1)/design.il rtl/top/dbk_top.sv syn/synth.tcl
	@mkdir -p $$(@D)
	SYN_STEP=top SYN_DESIGN=$$< SYN_INSTS="$(SYN_INSTS)" SYN_OUT=$$(@D) TMPDIR=/tmp \
	  $(TIMED) $$(@D)/time_synth.txt $(YOSYS) -q -l $$(@D)/synth.log -c syn/synth.tcl \
	  > /dev/null || { tail -20 $$(@D)/synth.log; exit 1; }

syn-units-$(1): $(foreach inst,$(SYN_INSTS),$(SYN_DIR)/$(1)/$(inst)/netlist.v) \
                $(SYN_DIR)/$(1)/top/netlist.v
endef

# $(1) build, $(2) instance
define syn_unit
$(SYN_DIR)/$(1)/$(2)/netlist.v: $(call syn_rtl,$(2)) syn/synth.tcl | $(SYN_DIR)/$(1)/design.il
	@mkdir -p $$(@D)
	SYN_STEP=unit SYN_DESIGN=$(SYN_DIR)/$(1)/design.il SYN_OUT=$$(@D) TMPDIR=/tmp \
	  SYN_MODULE='$(call syn_module,$(2))$$$$dbk_top.$(2)' \
	  $(TIMED) $$(@D)/time_synth.txt $(YOSYS) -q -l $$(@D)/synth.log -c syn/synth.tcl \
	  > /dev/null || { tail -20 $$(@D)/synth.log; exit 1; }
endef

$(foreach build,default small,$(eval $(call syn_build,$(build))))

# ----------------------------------------------------------------------------
# Timing of all netlists together
# ----------------------------------------------------------------------------
# The corners of the whole build are timed in separate runs, because one run of
# both needs more memory than this machine can be sure to have. The unit
# boundaries are reported from the slow corner.
# $(1) build, $(2) top module, $(3) netlists, $(4) output folder, $(5) units
define syn_sta
	@mkdir -p $(4)
	for corner in slow fast; do \
	  units="$$([ $$corner = slow ] && echo '$(5)')"; \
	  SYN_TOP='$(2)' SYN_OUT=$(4) SYN_NETLISTS="$(3)" SYN_INSTS="$$units" \
	    SYN_CORNERS=$$corner $(TIMED) $(4)/time_sta_$$corner.txt \
	    $(STA) -no_init -no_splash -exit syn/sta.tcl > $(4)/sta_$$corner.log 2>&1 \
	    || { tail -20 $(4)/sta_$$corner.log; exit 1; }; \
	done
endef

syn_netlists = $(SYN_DIR)/$(1)/top/netlist.v \
               $(foreach inst,$(SYN_INSTS),$(SYN_DIR)/$(1)/$(inst)/netlist.v)

# $(1) target, $(2) build
define syn_whole
$(1):
	$$(MAKE) -j$(SYN_JOBS) syn-units-$(2)
	$$(call syn_sta,$(2),dbk_top,$$(call syn_netlists,$(2)),$(SYN_DIR)/$(2)/sta,$(SYN_INSTS))
	$(PYTHON) syn/summary.py $(SYN_DIR)/$(2) $(SYN_INSTS)
endef

$(eval $(call syn_whole,synth,default))
$(eval $(call syn_whole,synth-small,small))

# ----------------------------------------------------------------------------
# One unit, timed alone with the port budgets of the constraint file
# ----------------------------------------------------------------------------
# UNIT names an instance (u_jet_sorter) or a module, and a module with more
# than one instance (dbk_sorter) gives each of them.
UNIT_INSTS = $(if $(filter u_%,$(UNIT)),$(UNIT),\
               $(foreach u,$(filter %:$(UNIT),$(SYN_UNITS)),$(word 1,$(subst :, ,$(u)))))
UNIT_DIR   = $(SYN_DIR)/$(SYN_CONFIG)

synth-unit:
	$(if $(UNIT_INSTS),,$(error UNIT must name an instance or module of dbk_top))
	$(MAKE) -j$(SYN_JOBS) $(foreach inst,$(UNIT_INSTS),$(UNIT_DIR)/$(inst)/netlist.v)
	set -e; for pair in $(foreach inst,$(UNIT_INSTS),$(inst):$(call syn_module,$(inst))); do \
	  inst=$${pair%%:*}; module=$${pair##*:}; out=$(UNIT_DIR)/$$inst/sta; mkdir -p $$out; \
	  SYN_TOP="$${module}\$$dbk_top.$${inst}" SYN_OUT=$$out SYN_INSTS="" \
	    SYN_NETLISTS=$(UNIT_DIR)/$$inst/netlist.v \
	    $(TIMED) $$out/time_sta.txt $(STA) -no_init -no_splash -exit syn/sta.tcl \
	    > $$out/sta.log 2>&1 || { tail -20 $$out/sta.log; exit 1; }; \
	done
	$(PYTHON) syn/summary.py --alone $(UNIT_DIR) $(UNIT_INSTS)

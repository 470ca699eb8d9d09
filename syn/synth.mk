# ============================================================================
# synth.mk : synthesis and static timing targets
# ============================================================================

PYTHON      ?= python3
YOSYS       ?= yosys
STA         ?= sta
SYN_DIR     ?= $(BUILD)/syn
SYN_CONFIG  ?= default
UNIT        ?=

.PHONY: synth synth-small synth-unit

# ----------------------------------------------------------------------------
# Synthesis and timing of one build, one top module
# ----------------------------------------------------------------------------
# $(1) build from scripts/builds.sh, $(2) top module, $(3) output folder
define syn_flow
	@mkdir -p $(3)
	source scripts/builds.sh && \
	  SYN_DEFINES="$$(build_defines $(1) | sed 's/+define+/-D /g')" \
	  SYN_TOP=$(2) SYN_OUT=$(3) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(3)/synth.log -c syn/synth.tcl > /dev/null \
	  || { tail -20 $(3)/synth.log; exit 1; }
	for corner in slow fast; do \
	  SYN_TOP=$(2) SYN_OUT=$(3) SYN_CORNER=$$corner \
	    $(STA) -no_init -no_splash -exit syn/sta.tcl > $(3)/sta_$$corner.log 2>&1 \
	    || { tail -20 $(3)/sta_$$corner.log; exit 1; }; \
	done
	$(PYTHON) syn/summary.py $(3) $(2)
endef

synth:
	$(call syn_flow,default,dbk_top,$(SYN_DIR)/default)

synth-small:
	$(call syn_flow,small,dbk_top,$(SYN_DIR)/small)

synth-unit:
	$(if $(UNIT),,$(error UNIT must name the module to synthesize))
	$(call syn_flow,$(SYN_CONFIG),$(UNIT),$(SYN_DIR)/$(SYN_CONFIG)-$(UNIT))

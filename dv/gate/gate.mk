# ============================================================================
# gate.mk : gate-level checks of the small build netlist
# ============================================================================

IVERILOG     ?= iverilog
VVP          ?= vvp
GATE_DIR     ?= $(BUILD)/gate
GATE_NETLIST ?= $(SYN_DIR)/small/netlist.v
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIBS    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_MACROS  := $(wildcard dv/gate/fake*.v)
GATE_DEFINES := $(shell source scripts/builds.sh && build_defines small | sed 's/+define+/-D/g')

.PHONY: gate gate-reset gate-top gate-ctrl

gate: gate-reset gate-top

$(GATE_NETLIST):
	$(MAKE) synth-small

# ----------------------------------------------------------------------------
# Reset from unknown state in Icarus, with the platform cell models
# ----------------------------------------------------------------------------
gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)/reset
	$(IVERILOG) -g2012 -o $(GATE_DIR)/reset/sim.vvp -I rtl/common $(GATE_DEFINES) \
	  rtl/common/dbk_pkg.sv dv/gate/tb_gate_reset.sv $(GATE_NETLIST) $(GATE_MACROS) \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
	  > $(GATE_DIR)/reset/build.log 2>&1 || { tail -20 $(GATE_DIR)/reset/build.log; exit 1; }
	$(VVP) -n $(GATE_DIR)/reset/sim.vvp > $(GATE_DIR)/reset/sim.log 2>&1; rc=$$?; \
	  tail -5 $(GATE_DIR)/reset/sim.log; \
	  grep -q "^TEST PASSED" $(GATE_DIR)/reset/sim.log && [ $$rc -eq 0 ]

# ----------------------------------------------------------------------------
# Top-level test on the netlist in Verilator
# ----------------------------------------------------------------------------
# Yosys replaces every cell by its Liberty function and flattens the netlist,
# so Verilator sees plain logic.
GATE_FLAT := $(GATE_DIR)/top/netlist_flat.v

$(GATE_FLAT): $(GATE_NETLIST) dv/gate/flatten.tcl $(GATE_MACROS)
	@mkdir -p $(@D)
	GATE_NETLIST=$(GATE_NETLIST) GATE_TOP=dbk_top GATE_FLAT=$@ GATE_LIBS=$(GATE_LIBS) \
	  $(YOSYS) -q -l $(@D)/flatten.log -c dv/gate/flatten.tcl > /dev/null \
	  || { tail -20 $(@D)/flatten.log; exit 1; }

$(GATE_DIR)/top/Vtb_top: $(GATE_FLAT) $(TOP_SOURCES)
	$(VERILATOR) $(SIM_FLAGS) --timescale 1ps/1ps $(TOP_DEFINES_small) \
	  +incdir+rtl/common rtl/common/dbk_pkg.sv rtl/common/dbk_reg_pkg.sv $(GATE_FLAT) \
	  -f $(TOP_TB_F) --top-module tb_top -Mdir $(@D)/obj -o ../Vtb_top \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

gate-top: $(GATE_DIR)/top/Vtb_top
	@mkdir -p $(GATE_DIR)/top/run
	@rm -f $(addprefix $(GATE_DIR)/top/run/,$(TOP_LOGS))
	$(GATE_DIR)/top/Vtb_top $(RUN_FLAGS) +test=small +outdir=$(GATE_DIR)/top/run +seed=$(SEED) \
	  > $(GATE_DIR)/top/run/sim.log 2>&1; rc=$$?; \
	  tail -5 $(GATE_DIR)/top/run/sim.log; \
	  grep -q "^TEST PASSED" $(GATE_DIR)/top/run/sim.log && [ $$rc -eq 0 ]
	$(PYTHON) $(TOP_CHECKER) $(GATE_DIR)/top/run

# ----------------------------------------------------------------------------
# Unit test of the routed control unit, the same route on a smaller netlist
# ----------------------------------------------------------------------------
GATE_CTRL_NETLIST ?= $(PNR_DIR)/dbk_ctrl/results/asap7/dbk_ctrl_$(PNR_BUILD)/base/6_final.v
GATE_CTRL_FLAT    := $(GATE_DIR)/ctrl/netlist_flat.v

$(GATE_CTRL_FLAT): $(GATE_CTRL_NETLIST) dv/gate/flatten.tcl
	@mkdir -p $(@D)
	GATE_NETLIST=$(GATE_CTRL_NETLIST) GATE_TOP=dbk_ctrl GATE_FLAT=$@ GATE_LIBS=$(GATE_LIBS) \
	  $(YOSYS) -q -l $(@D)/flatten.log -c dv/gate/flatten.tcl > /dev/null \
	  || { tail -20 $(@D)/flatten.log; exit 1; }

$(GATE_DIR)/ctrl/Vtb: $(GATE_CTRL_FLAT) dv/unit/ctrl/tb_ctrl.sv
	$(VERILATOR) $(SIM_FLAGS) $(TOP_DEFINES_$(PNR_BUILD)) +incdir+rtl/common \
	  rtl/common/dbk_pkg.sv rtl/common/dbk_reg_pkg.sv $(GATE_CTRL_FLAT) dv/unit/ctrl/tb_ctrl.sv \
	  --top-module tb_ctrl -Mdir $(@D)/obj -o ../Vtb \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

gate-ctrl: $(GATE_DIR)/ctrl/Vtb
	cd $(GATE_DIR)/ctrl && ./Vtb $(RUN_FLAGS) > sim.log 2>&1; rc=$$?; \
	  tail -5 sim.log; grep -q "^TEST PASSED" sim.log && [ $$rc -eq 0 ]

# ============================================================================
# flatten.tcl : netlist to flat simulation model
# ============================================================================

yosys -import
source dv/gate/liberty.tcl

set netlist  $::env(GATE_NETLIST)
set top      $::env(GATE_TOP)
set out_file $::env(GATE_FLAT)

# ----------------------------------------------------------------------------
# Cell functions from Liberty, macros and clock gate from their models
# ----------------------------------------------------------------------------
read_cell_libraries $::env(GATE_LIBS) [file dirname $out_file]
foreach model [glob dv/gate/fake*.v dv/gate/ICG*.v] {
  read_verilog -lib $model
}

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
# The macros and clock gates stay instances and are simulated from their own
# models. Inner names are made private so that the port nets of every cell,
# which flatten keeps as aliases, are merged into their drivers.
read_verilog $netlist
hierarchy -check -top $top
yosys proc
flatten -noscopeinfo
yosys rename -hide w:*
opt_clean -purge
write_verilog -noattr $out_file

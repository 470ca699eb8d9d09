# ============================================================================
# cells.tcl : standard cell simulation models from Liberty
# ============================================================================

yosys -import
source dv/gate/liberty.tcl

set out_file $::env(GATE_CELLS_OUT)

# ----------------------------------------------------------------------------
# Cell functions
# ----------------------------------------------------------------------------
# Cells without a function that Yosys reads (clock gates, fillers) are left
# out. The netlist uses no filler, the clock gate has its own model, and a
# missing module stops the build.
read_cell_libraries $::env(GATE_LIBS) [file dirname $out_file]

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
# Liberty gives every flip-flop a second state variable for the inverted
# output, which no cell drives to a pin, so it is removed here.
opt_clean -purge
write_verilog -noattr $out_file

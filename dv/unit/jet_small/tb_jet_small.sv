// ============================================================================
// tb_jet_small.sv : jet testbench at the reduced 4x8 core, 7x7 window
// ============================================================================

module tb_jet_small;

  tb_jet u_tb ();

endmodule

// ============================================================================
// tb_jet_e8p12.sv : jet testbench at the 8x12 core, 9x9 window
// ============================================================================

module tb_jet_e8p12;

  // Five times the random crossings of the other jet tests, for more seeds on the core edges
  tb_jet #(.CROSSINGS(200)) u_tb ();

  // The build defines must have reached the package
  tb_build_check #(
      .ETA(8),
      .PHI(12),
      .WINDOW(9)
  ) u_build_check ();

endmodule

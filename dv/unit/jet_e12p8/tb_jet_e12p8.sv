// ============================================================================
// tb_jet_e12p8.sv : jet testbench at the 12x8 core, 7x7 window
// ============================================================================

module tb_jet_e12p8;

  // Five times the random crossings of the other jet tests, for more seeds on the core edges
  tb_jet #(.CROSSINGS(200)) u_tb ();

  // The build defines must have reached the package
  tb_build_check #(
      .ETA(12),
      .PHI(8),
      .WINDOW(7)
  ) u_build_check ();

endmodule

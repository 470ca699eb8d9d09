// ============================================================================
// tb_egamma_e8p12.sv : e/gamma testbench at the 8x12 core
// ============================================================================

module tb_egamma_e8p12;

  tb_egamma u_tb ();

  // The build defines must have reached the package
  tb_build_check #(
      .ETA(8),
      .PHI(12)
  ) u_build_check ();

endmodule

// ============================================================================
// tb_egamma_e12p8.sv : e/gamma testbench at the 12x8 core
// ============================================================================

module tb_egamma_e12p8;

  tb_egamma u_tb ();

  // The build defines must have reached the package
  tb_build_check #(
      .ETA(12),
      .PHI(8)
  ) u_build_check ();

endmodule

// ============================================================================
// tb_tau_e8p12.sv : tau finder testbench at the 8x12 core
// ============================================================================

module tb_tau_e8p12;

  tb_egamma #(.LAYER(dbk_egamma_pkg::EG_LAYER_TOTAL)) u_tb ();

  // The build defines must have reached the package
  tb_build_check #(
      .ETA(8),
      .PHI(12)
  ) u_build_check ();

endmodule

// ============================================================================
// tb_tau_e12p8.sv : tau finder testbench at the 12x8 core
// ============================================================================

module tb_tau_e12p8;

  tb_egamma #(.LAYER(dbk_egamma_pkg::EG_LAYER_TOTAL)) u_tb ();

  // The build defines must have reached the package
  tb_build_check #(
      .ETA(12),
      .PHI(8)
  ) u_build_check ();

endmodule

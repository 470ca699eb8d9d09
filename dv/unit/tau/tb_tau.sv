// ============================================================================
// tb_tau.sv : tau finder testbench at the default core
// ============================================================================

module tb_tau;

  tb_egamma #(.LAYER(dbk_egamma_pkg::EG_LAYER_TOTAL)) u_tb ();

endmodule

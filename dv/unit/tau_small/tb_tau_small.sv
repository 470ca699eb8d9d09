// ============================================================================
// tb_tau_small.sv : tau finder testbench at the reduced 4x8 core
// ============================================================================

module tb_tau_small;

  tb_egamma #(.LAYER(dbk_egamma_pkg::EG_LAYER_TOTAL)) u_tb ();

endmodule

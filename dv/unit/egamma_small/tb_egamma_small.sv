// ============================================================================
// tb_egamma_small.sv : e/gamma testbench at the reduced 4x8 core
// ============================================================================

module tb_egamma_small;

  tb_egamma u_tb ();

endmodule

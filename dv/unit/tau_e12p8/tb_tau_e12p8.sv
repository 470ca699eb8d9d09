// ============================================================================
// tb_tau_e12p8.sv : tau finder testbench at the 12x8 core
// ============================================================================

module tb_tau_e12p8;
  import dbk_pkg::*;

  tb_egamma #(.LAYER(dbk_egamma_pkg::EG_LAYER_TOTAL)) u_tb ();

  // The build defines must have reached the package
  initial begin
    if (CORE_ETA != 12 || CORE_PHI != 8) begin
      $display("TEST FAILED: build is %0dx%0d, not 12x8", CORE_ETA, CORE_PHI);
      $fatal(1);
    end
  end

endmodule

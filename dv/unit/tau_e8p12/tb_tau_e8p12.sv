// ============================================================================
// tb_tau_e8p12.sv : tau finder testbench at the 8x12 core
// ============================================================================

module tb_tau_e8p12;
  import dbk_pkg::*;

  tb_egamma #(.LAYER(dbk_egamma_pkg::EG_LAYER_TOTAL)) u_tb ();

  // The build defines must have reached the package
  initial begin
    if (CORE_ETA != 8 || CORE_PHI != 12) begin
      $display("TEST FAILED: build is %0dx%0d, not 8x12", CORE_ETA, CORE_PHI);
      $fatal(1);
    end
  end

endmodule

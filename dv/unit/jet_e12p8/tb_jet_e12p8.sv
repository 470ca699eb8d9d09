// ============================================================================
// tb_jet_e12p8.sv : jet testbench at the 12x8 core, 7x7 window
// ============================================================================

module tb_jet_e12p8;
  import dbk_pkg::*;

  // Five times the random crossings of the other jet tests, for more seeds on the core edges
  tb_jet #(.CROSSINGS(200)) u_tb ();

  // The build defines must have reached the package
  initial begin
    if (CORE_ETA != 12 || CORE_PHI != 8 || JET_WINDOW != 7) begin
      $display("TEST FAILED: build is %0dx%0d, window %0d, not 12x8, window 7", CORE_ETA, CORE_PHI,
               JET_WINDOW);
      $fatal(1);
    end
  end

endmodule

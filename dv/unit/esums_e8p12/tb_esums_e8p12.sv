// ============================================================================
// tb_esums_e8p12.sv : energy sums testbench at the 8x12 core
// ============================================================================

module tb_esums_e8p12;
  import dbk_pkg::*;

  tb_esums u_tb ();

  // The build defines must have reached the package
  initial begin
    if (CORE_ETA != 8 || CORE_PHI != 12 || JET_WINDOW != 9) begin
      $display("TEST FAILED: build is %0dx%0d, window %0d, not 8x12, window 9", CORE_ETA, CORE_PHI,
               JET_WINDOW);
      $fatal(1);
    end
  end

endmodule

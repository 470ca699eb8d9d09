// ============================================================================
// tb_esums_e12p8.sv : energy sums testbench at the 12x8 core
// ============================================================================

module tb_esums_e12p8;
  import dbk_pkg::*;

  tb_esums u_tb ();

  // The build defines must have reached the package
  initial begin
    if (CORE_ETA != 12 || CORE_PHI != 8 || JET_WINDOW != 7) begin
      $display("TEST FAILED: build is %0dx%0d, window %0d, not 12x8, window 7", CORE_ETA, CORE_PHI,
               JET_WINDOW);
      $fatal(1);
    end
  end

endmodule

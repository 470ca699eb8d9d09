// ============================================================================
// tb_build_check.sv : build defines seen by the package of a unit model
// ============================================================================

// A WINDOW of 0 leaves the jet window unchecked
module tb_build_check #(
    parameter int ETA    = 4,
    parameter int PHI    = 8,
    parameter int WINDOW = 0
);
  import dbk_pkg::*;

  initial begin
    if (WINDOW == 0 && (CORE_ETA != ETA || CORE_PHI != PHI)) begin
      $display("TEST FAILED: build is %0dx%0d, not %0dx%0d", CORE_ETA, CORE_PHI, ETA, PHI);
      $fatal(1);
    end
    if (WINDOW != 0 && (CORE_ETA != ETA || CORE_PHI != PHI || JET_WINDOW != WINDOW)) begin
      $display("TEST FAILED: build is %0dx%0d, window %0d, not %0dx%0d, window %0d", CORE_ETA,
               CORE_PHI, JET_WINDOW, ETA, PHI, WINDOW);
      $fatal(1);
    end
  end

endmodule

// ============================================================================
// tb_esums_e8p12.sv : energy sums testbench at the 8x12 core
// ============================================================================

module tb_esums_e8p12;

  tb_esums u_tb ();

  // The build defines must have reached the package
  tb_build_check #(
      .ETA(8),
      .PHI(12),
      .WINDOW(9)
  ) u_build_check ();

endmodule

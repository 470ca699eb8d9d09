// ============================================================================
// tb_esums_e12p8.sv : energy sums testbench at the 12x8 core
// ============================================================================

module tb_esums_e12p8;

  tb_esums u_tb ();

  // The build defines must have reached the package
  tb_build_check #(
      .ETA(12),
      .PHI(8),
      .WINDOW(7)
  ) u_build_check ();

endmodule

// ============================================================================
// tb_esums_small.sv : energy sums testbench at the smallest build
// ============================================================================

module tb_esums_small;

  tb_esums u_tb ();

endmodule

// ============================================================================
// tb_sorter_e8p24.sv : sorter unit test at the 8x24 build, 16 objects
// ============================================================================

module tb_sorter_e8p24;

  // Batches of CORE_PHI 12 and 28 follow the build shapes
  // verilog_format: off
  tb_sorter_sizes #(
      .BUILD_ETA    (8),
      .BUILD_PHI    (24),
      .BUILD_OBJECTS(16),
      .NUM_SHAPES   (8),
      .SHAPE_BATCH  ('{6, 24, 6, 24, 3, 12, 7, 28}),
      .SHAPE_BATCHES('{2, 2, 2, 2, 2, 2, 2, 2}),
      .SHAPE_OUT    ('{16, 16, 8, 12, 12, 8, 16, 12}),
      .SHAPE_SEED   ('{31, 32, 33, 34, 35, 36, 37, 38})
  ) u_sizes ();
  // verilog_format: on

endmodule

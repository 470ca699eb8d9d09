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
      .SHAPE_BATCH  ('{0: 6, 1: 24, 2: 6, 3: 24, 4: 3, 5: 12, 6: 7, 7: 28, default: 0}),
      .SHAPE_BATCHES('{0: 2, 1: 2, 2: 2, 3: 2, 4: 2, 5: 2, 6: 2, 7: 2, default: 0}),
      .SHAPE_OUT    ('{0: 16, 1: 16, 2: 8, 3: 12, 4: 12, 5: 8, 6: 16, 7: 12, default: 0}),
      .SHAPE_SEED   ('{0: 31, 1: 32, 2: 33, 3: 34, 4: 35, 5: 36, 6: 37, 7: 38, default: 0})
  ) u_sizes ();
  // verilog_format: on

endmodule

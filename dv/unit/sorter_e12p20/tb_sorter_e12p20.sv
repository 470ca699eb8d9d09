// ============================================================================
// tb_sorter_e12p20.sv : sorter unit test at the 12x20 build, 12 objects
// ============================================================================

module tb_sorter_e12p20;

  // Batches of CORE_PHI 12 and 28 follow the build shapes
  // verilog_format: off
  tb_sorter_sizes #(
      .BUILD_ETA    (12),
      .BUILD_PHI    (20),
      .BUILD_OBJECTS(12),
      .NUM_SHAPES   (8),
      .SHAPE_BATCH  ('{0: 5, 1: 20, 2: 5, 3: 20, 4: 3, 5: 12, 6: 7, 7: 28, default: 0}),
      .SHAPE_BATCHES('{0: 3, 1: 3, 2: 3, 3: 3, 4: 3, 5: 3, 6: 3, 7: 3, default: 0}),
      .SHAPE_OUT    ('{0: 12, 1: 12, 2: 16, 3: 8, 4: 8, 5: 16, 6: 12, 7: 16, default: 0}),
      .SHAPE_SEED   ('{0: 31, 1: 32, 2: 33, 3: 34, 4: 35, 5: 36, 6: 37, 7: 38, default: 0})
  ) u_sizes ();
  // verilog_format: on

endmodule

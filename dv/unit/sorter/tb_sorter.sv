// ============================================================================
// tb_sorter.sv : sorter unit test at the build sizes and reduced shapes
// ============================================================================

module tb_sorter;
  import dbk_pkg::*;

  // Build shapes first, then one-batch and three-batch shapes of the reduced
  // builds, including fewer candidates than output slots, then the build
  // shapes and the 8x16 shapes at 8 and 12 objects.
  // verilog_format: off
  tb_sorter_sizes #(
      .BUILD_ETA    (16),
      .BUILD_PHI    (32),
      .BUILD_OBJECTS(16),
      .NUM_CROSSINGS(400),
      .RESET_GAP    (1003),
      .RESET_CYCLES (4),
      .WATCHDOG     (60000),
      .NUM_SHAPES   (16),
      .SHAPE_BATCH  ('{JET_BATCH, EG_BATCH, 8, 32, 2, 8, 4, 16, 1, 16, 8, 32, 8, 32, 4, 16}),
      .SHAPE_BATCHES('{CORE_GROUPS, CORE_GROUPS, 1, 1, 1, 1, 3, 3, 1, 2, 4, 4, 4, 4, 2, 2}),
      .SHAPE_OUT    ('{NUM_OBJECTS, NUM_OBJECTS, 8, 16, 8, 12, 12, 9, 8, 16, 8, 8, 12, 12, 12, 12}),
      .SHAPE_SEED   ('{11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26})
  ) u_sizes ();
  // verilog_format: on

endmodule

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
      .SHAPE_BATCH  ('{5, 20, 5, 20, 3, 12, 7, 28}),
      .SHAPE_BATCHES('{3, 3, 3, 3, 3, 3, 3, 3}),
      .SHAPE_OUT    ('{12, 12, 16, 8, 8, 16, 12, 16}),
      .SHAPE_SEED   ('{31, 32, 33, 34, 35, 36, 37, 38})
  ) u_sizes ();
  // verilog_format: on

endmodule

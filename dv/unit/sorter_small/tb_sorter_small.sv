// ============================================================================
// tb_sorter_small.sv : sorter unit test at the 4x8 reduced build
// ============================================================================

module tb_sorter_small;
  import dbk_pkg::*;

  // Jet and cluster shapes of the build only
  // verilog_format: off
  tb_sorter_sizes #(
      .BUILD_ETA    (4),
      .BUILD_PHI    (8),
      .BUILD_OBJECTS(8),
      .NUM_CROSSINGS(300),
      .RESET_GAP    (700),
      .RESET_CYCLES (2),
      .WATCHDOG     (20000),
      .NUM_SHAPES   (2),
      .SHAPE_BATCH  ('{0: JET_BATCH, 1: EG_BATCH, default: 0}),
      .SHAPE_BATCHES('{0: CORE_GROUPS, 1: CORE_GROUPS, default: 0}),
      .SHAPE_OUT    ('{0: NUM_OBJECTS, 1: NUM_OBJECTS, default: 0}),
      .SHAPE_SEED   ('{0: 21, 1: 22, default: 0})
  ) u_sizes ();
  // verilog_format: on

endmodule

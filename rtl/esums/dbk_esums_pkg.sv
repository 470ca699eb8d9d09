// ============================================================================
// dbk_esums_pkg.sv : energy sum pipeline stages and timing
// ============================================================================

package dbk_esums_pkg;

  import dbk_pkg::*;

  // --------------------------------------------------------------------------
  // Pipeline stages
  // --------------------------------------------------------------------------
  // Row sums: column sums, products, accumulation, result queue write.
  // HT: threshold, accumulation, output register.
  // verilog_format: off
  localparam int ESUMS_ROW_STAGES = 4;
  localparam int ESUMS_HT_STAGES  = 3;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Timing, cycles after rows_first
  // --------------------------------------------------------------------------
  // The row sums of a crossing can be read from the result queue from
  // ESUMS_ROWS_QUEUED_DELAY on. The sums leave ESUMS_HT_STAGES after the last
  // jet batch of dbk_jet.
  // verilog_format: off
  localparam int ESUMS_ROWS_QUEUED_DELAY = LAST_CORE_GROUP + ESUMS_ROW_STAGES;
  localparam int ESUMS_DONE_DELAY        = dbk_jet_pkg::JET_LAST_BATCH_DELAY + ESUMS_HT_STAGES;
  // verilog_format: on

endpackage

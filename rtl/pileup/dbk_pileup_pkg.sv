// ============================================================================
// dbk_pileup_pkg.sv : pile-up estimator pipeline timing
// ============================================================================

package dbk_pileup_pkg;

  // --------------------------------------------------------------------------
  // Pipeline stages
  // --------------------------------------------------------------------------
  // Register stages from a row group to its terms: threshold, chunk sums,
  // row sums, reciprocal, density frame, window sum, term. The window of a
  // group reaches into the next group, which arrives one cycle later.
  // verilog_format: off
  localparam int PU_STAGES    = 7;
  localparam int PU_LOOKAHEAD = 1;
  localparam int PU_LATENCY   = PU_STAGES + PU_LOOKAHEAD;
  // verilog_format: on

endpackage

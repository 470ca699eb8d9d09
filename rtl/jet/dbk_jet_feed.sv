// ============================================================================
// dbk_jet_feed.sv : tower totals and row taps of the jet finder
// ============================================================================

module dbk_jet_feed
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               rows_valid_i,
    input  logic                               rows_first_i,
    input  row_group_t                         rows_i,
    output total_group_t                       totals_o,
    output total_row_t                         above_o,
    output total_row_t   [WINDOW_HI:WINDOW_LO] frame_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Tower totals and their delay taps
  // ==========================================================================
  total_group_t arriving;

  always_comb begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int c = 0; c < PHI; c++) begin
        arriving[r][c].total = TOTAL_W'(rows_i[r][c].em) + TOTAL_W'(rows_i[r][c].had);
        arriving[r][c].sat   = (rows_i[r][c].em == ET_SAT) || (rows_i[r][c].had == ET_SAT);
      end
    end
  end

  // The taps shift every cycle, because the stream sends the groups of a
  // crossing on consecutive cycles and every consumer reads a fixed tap.
  // The 7x7 window leaves the outer row and columns of the oldest tap unread.
  /* verilator lint_off UNUSEDSIGNAL */
  total_group_t [TOTAL_TAPS-1:0] totals_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          first_q;

  always_ff @(posedge clk_i) begin
    totals_q[0] <= arriving;
    for (int d = 1; d < TOTAL_TAPS; d++) begin
      totals_q[d] <= totals_q[d-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= rows_valid_i && rows_first_i;
    end
  end

  // ==========================================================================
  // Seed block and its upper neighbour
  // ==========================================================================
  // Rows before group 0 read as zero.
  assign totals_o = totals_q[0];
  assign above_o  = first_q ? '0 : totals_q[1][ROWS_PER_GROUP-1];

  // ==========================================================================
  // Window frame
  // ==========================================================================
  // The sums read older taps than the seed test, so that both reach the
  // tile select in the same cycle.
  always_comb begin
    for (int f = WINDOW_LO; f <= WINDOW_HI; f++) begin
      frame_o[f] = totals_q[SUM_TAP+FRAME_GROUPS-1-f/ROWS_PER_GROUP][f%ROWS_PER_GROUP];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT_KNOWN(first_known_a, first_q, clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_jet_seed.sv : jet seed test by separable maximum filter
// ============================================================================

module dbk_jet_seed
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  total_group_t                                    totals_i,
    input  total_row_t                                      above_i,
    input  tower_row_t                                      below_i,
    input  logic         [    SEED_SUM_W-1:0]               threshold_i,
    output logic         [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // 3x3 sums and the frame of three blocks
  // ==========================================================================
  // The 7x7 window leaves the last frame row to the shift alone.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FRAME_ROWS-1:WINDOW_LO][COL_HI:COL_LO][SEED_SUM_W-1:0] frame_q;
  /* verilator lint_on UNUSEDSIGNAL */

  dbk_jet_seed_frame u_frame (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .totals_i(totals_i),
      .above_i (above_i),
      .below_i (below_i),
      .frame_o (frame_q)
  );

  // ==========================================================================
  // Vertical maximum in column slices
  // ==========================================================================
  // verilog_format: off
  localparam int SLICES     = 2;
  localparam int SLICE_COLS = (COL_HI - COL_LO + 1) / SLICES;
  // verilog_format: on

  // The column count is even in every build, so both slices are alike.
  if (SLICES * SLICE_COLS != COL_HI - COL_LO + 1) begin : g_slice_check
    $error("seed columns do not split into equal slices");
  end

  logic [ROWS_PER_GROUP-1:0][COL_HI:COL_LO][SEED_SUM_W-1:0] column_sum_q;
  logic [ROWS_PER_GROUP-1:0][COL_HI:COL_LO][   FRAME_W-1:0] column_row_q;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    logic [WINDOW_HI:WINDOW_LO][SLICE_COLS-1:0][SEED_SUM_W-1:0] frame;
    logic [ ROWS_PER_GROUP-1:0][SLICE_COLS-1:0][SEED_SUM_W-1:0] sum_q;
    logic [ ROWS_PER_GROUP-1:0][SLICE_COLS-1:0][   FRAME_W-1:0] row_q;

    for (genvar c = 0; c < SLICE_COLS; c++) begin : g_col
      for (genvar f = WINDOW_LO; f <= WINDOW_HI; f++) begin : g_frame
        assign frame[f][c] = frame_q[f][COL_LO+SLICE_COLS*s+c];
      end
      for (genvar i = 0; i < ROWS_PER_GROUP; i++) begin : g_row
        assign column_sum_q[i][COL_LO+SLICE_COLS*s+c] = sum_q[i][c];
        assign column_row_q[i][COL_LO+SLICE_COLS*s+c] = row_q[i][c];
      end
    end

    dbk_jet_seed_vmax #(
        .COLS(SLICE_COLS)
    ) u_vmax (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .frame_i(frame),
        .sum_o  (sum_q),
        .row_o  (row_q)
    );
  end

  // ==========================================================================
  // Horizontal maximum
  // ==========================================================================
  seed_key_t [ROWS_PER_GROUP-1:0][COL_HI-SPAN+1:COL_LO]                 hspan_q;
  logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0][SEED_SUM_W-1:0] own_sum_q;
  logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0]                 own_row_q;
  logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0]                 eligible_q;

  dbk_jet_seed_hmax u_hmax (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .column_sum_i(column_sum_q),
      .column_row_i(column_row_q),
      .threshold_i (threshold_i),
      .hspan_o     (hspan_q),
      .own_sum_o   (own_sum_q),
      .own_row_o   (own_row_q),
      .eligible_o  (eligible_q)
  );

  // ==========================================================================
  // Seed flags
  // ==========================================================================
  dbk_jet_seed_flag u_flag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hspan_i   (hspan_q),
      .own_sum_i (own_sum_q),
      .own_row_i (own_row_q),
      .eligible_i(eligible_q),
      .seed_o    (seed_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT_KNOWN(threshold_known_a, threshold_i, clk_i, rst_ni)

endmodule

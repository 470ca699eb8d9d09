// ============================================================================
// dbk_jet_seed_hmax.sv : horizontal maximum filter and seed eligibility
// ============================================================================

module dbk_jet_seed_hmax
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    input  logic      [ROWS_PER_GROUP-1:0][       COL_HI:COL_LO][SEED_SUM_W-1:0] column_sum_i,
    input  logic      [ROWS_PER_GROUP-1:0][       COL_HI:COL_LO][   FRAME_W-1:0] column_row_i,
    input  logic      [    SEED_SUM_W-1:0]                                       threshold_i,
    output seed_key_t [ROWS_PER_GROUP-1:0][COL_HI-SPAN+1:COL_LO]                 hspan_o,
    output logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0][SEED_SUM_W-1:0] own_sum_o,
    output logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0]                 own_row_o,
    output logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0]                 eligible_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Column winners
  // ==========================================================================
  seed_key_t [ROWS_PER_GROUP-1:0][COL_HI:COL_LO] column;

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = COL_LO; c <= COL_HI; c++) begin
        column[i][c] = make_key(column_sum_i[i][c], column_row_i[i][c], PHI_W'(c));
      end
    end
  end

  // ==========================================================================
  // Spans of four columns
  // ==========================================================================
  // verilog_format: off
  localparam int HSPAN_LO = COL_LO;
  localparam int HSPAN_HI = COL_HI - SPAN + 1;
  // verilog_format: on

  seed_key_t [ROWS_PER_GROUP-1:0][HSPAN_HI:HSPAN_LO]                 hspan_d;
  seed_key_t [ROWS_PER_GROUP-1:0][HSPAN_HI:HSPAN_LO]                 hspan_q;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0][SEED_SUM_W-1:0] own_sum_q;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0]                 own_row_d;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0]                 own_row_q;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0]                 eligible_d;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0]                 eligible_q;

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int j = HSPAN_LO; j <= HSPAN_HI; j++) begin
        hspan_d[i][j] =
            key_max(key_max(column[i][j], column[i][j+1]), key_max(column[i][j+2], column[i][j+3]));
      end
      for (int c = 0; c < CORE_PHI; c++) begin
        own_row_d[i][c] = column_row_i[i][HALO+c] == FRAME_W'(SEED_ROW + i);
        eligible_d[i][c] = (column_sum_i[i][HALO+c] >= threshold_i)
                         && (column_sum_i[i][HALO+c] != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hspan_q    <= hspan_d;
    own_row_q  <= own_row_d;
    eligible_q <= eligible_d;
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        own_sum_q[i][c] <= column_sum_i[i][HALO+c];
      end
    end
  end

  assign hspan_o    = hspan_q;
  assign own_sum_o  = own_sum_q;
  assign own_row_o  = own_row_q;
  assign eligible_o = eligible_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT_KNOWN(threshold_known_a, threshold_i, clk_i, rst_ni)

endmodule

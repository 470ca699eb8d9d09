// ============================================================================
// dbk_jet_sum.sv : jet window sums from vertical and horizontal strips
// ============================================================================

module dbk_jet_sum
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  total_row_t [WINDOW_HI:WINDOW_LO]                              frame_i,
    output logic       [ ROWS_PER_GROUP-1:0][CORE_PHI-1:0][JET_SUM_W-1:0] sum_o,
    output logic       [ ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                sat_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Vertical strips
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][COL_HI:COL_LO][STRIP_W-1:0] strip_d;
  logic [ROWS_PER_GROUP-1:0][COL_HI:COL_LO][STRIP_W-1:0] strip_q;
  logic [ROWS_PER_GROUP-1:0][COL_HI:COL_LO] strip_sat_d;
  logic [ROWS_PER_GROUP-1:0][COL_HI:COL_LO] strip_sat_q;

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = COL_LO; c <= COL_HI; c++) begin
        strip_d[i][c]     = '0;
        strip_sat_d[i][c] = 1'b0;
        for (int f = SEED_ROW + i - JET_HALF; f <= SEED_ROW + i + JET_HALF; f++) begin
          strip_d[i][c]     = strip_d[i][c] + STRIP_W'(frame_i[f][c].total);
          strip_sat_d[i][c] = strip_sat_d[i][c] | frame_i[f][c].sat;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    strip_q     <= strip_d;
    strip_sat_q <= strip_sat_d;
  end

  // ==========================================================================
  // Horizontal strips
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][JET_SUM_W-1:0] sum_d;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][JET_SUM_W-1:0] sum_q;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                sat_d;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                sat_q;

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        sum_d[i][c] = '0;
        sat_d[i][c] = 1'b0;
        for (int k = HALO + c - JET_HALF; k <= HALO + c + JET_HALF; k++) begin
          sum_d[i][c] = sum_d[i][c] + JET_SUM_W'(strip_q[i][k]);
          sat_d[i][c] = sat_d[i][c] | strip_sat_q[i][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
    sat_q <= sat_d;
  end

  assign sum_o = sum_q;
  assign sat_o = sat_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // A saturated layer alone contributes ET_SAT to the window sum
  logic sat_below_layer;

  always_comb begin
    sat_below_layer = 1'b0;
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        sat_below_layer |= sat_q[i][c] && (sum_q[i][c] < JET_SUM_W'(ET_SAT));
      end
    end
  end

  `DBK_ASSERT(sat_sum_floor_a, !sat_below_layer, clk_i, rst_ni)
`endif

endmodule

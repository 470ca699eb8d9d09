// ============================================================================
// dbk_jet_seed_frame_chk.sv : seed frame against direct nine-tower sums
// ============================================================================

module dbk_jet_seed_frame_chk
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input logic                                                                 clk_i,
    input logic                                                                 rst_ni,
    input total_group_t                                                         totals_i,
    input total_row_t                                                           above_i,
    input tower_row_t                                                           below_i,
    input logic         [FRAME_ROWS-1:WINDOW_LO][COL_HI:COL_LO][SEED_SUM_W-1:0] frame_i
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Direct sums of each arriving group
  // ==========================================================================
  localparam int REF_DELAY = FRAME_GROUPS + 1;

  int unsigned extended[-1:ROWS_PER_GROUP][PHI];
  int unsigned direct_sum[ROWS_PER_GROUP-1:0][COL_HI:COL_LO];
  int unsigned direct_q[REF_DELAY-1:0][ROWS_PER_GROUP-1:0][COL_HI:COL_LO];

  always_comb begin
    for (int c = 0; c < PHI; c++) begin
      extended[-1][c] = int'(above_i[c].total);
      for (int r = 0; r < ROWS_PER_GROUP; r++) begin
        extended[r][c] = int'(totals_i[r][c].total);
      end
      extended[ROWS_PER_GROUP][c] = int'(below_i[c].em) + int'(below_i[c].had);
    end
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int c = COL_LO; c <= COL_HI; c++) begin
        direct_sum[r][c] = 0;
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dc = -1; dc <= 1; dc++) begin
            if (c + dc >= 0 && c + dc < PHI) begin
              direct_sum[r][c] += extended[r+dr][c+dc];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    direct_q[0] <= direct_sum;
    for (int d = 1; d < REF_DELAY; d++) begin
      direct_q[d] <= direct_q[d-1];
    end
  end

  // ==========================================================================
  // Frame comparison
  // ==========================================================================
  // Each frame group is compared only once the cycles since reset cover its
  // reference sum.
  logic [REF_DELAY-1:0] cycles_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_seen_q <= '0;
    end else begin
      cycles_seen_q <= {cycles_seen_q[REF_DELAY-2:0], 1'b1};
    end
  end

  // Frame group g holds the group that arrived FRAME_GROUPS + 1 - g cycles ago
  logic frame_mismatch;

  always_comb begin
    frame_mismatch = 1'b0;
    for (int g = 0; g < FRAME_GROUPS; g++) begin
      for (int r = 0; r < ROWS_PER_GROUP; r++) begin
        for (int c = COL_LO; c <= COL_HI; c++) begin
          int f;

          f = ROWS_PER_GROUP * g + r;
          if (cycles_seen_q[FRAME_GROUPS-g] && f >= WINDOW_LO) begin
            frame_mismatch |= int'(frame_i[f][c]) != direct_q[FRAME_GROUPS-g][r][c];
          end
        end
      end
    end
  end

  `DBK_ASSERT(frame_sums_direct_a, !frame_mismatch, clk_i, rst_ni)

endmodule

bind dbk_jet_seed_frame dbk_jet_seed_frame_chk u_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .totals_i(totals_i),
    .above_i (above_i),
    .below_i (below_i),
    .frame_i (frame_o)
);

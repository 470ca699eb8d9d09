// ============================================================================
// dbk_jet_seed_frame.sv : 3x3 seed sums and their row frame
// ============================================================================

module dbk_jet_seed_frame
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    input  total_group_t                                                         totals_i,
    input  total_row_t                                                           above_i,
    input  tower_row_t                                                           below_i,
    output logic         [FRAME_ROWS-1:WINDOW_LO][COL_HI:COL_LO][SEED_SUM_W-1:0] frame_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Vertical 3-sums
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][PHI-1:0][V3_W-1:0] v3_d;
  logic [ROWS_PER_GROUP-1:0][PHI-1:0][V3_W-1:0] v3_q;

  // The row below the block comes straight from the stream, so its two
  // layers enter the carry-save tree instead of a separate total adder.
  always_comb begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int c = 0; c < PHI; c++) begin
        if (r == 0) begin
          v3_d[r][c] = V3_W'(above_i[c].total) + V3_W'(totals_i[r][c].total)
                     + V3_W'(totals_i[r+1][c].total);
        end else if (r == ROWS_PER_GROUP - 1) begin
          v3_d[r][c] = V3_W'(totals_i[r-1][c].total) + V3_W'(totals_i[r][c].total)
                     + V3_W'(below_i[c].em) + V3_W'(below_i[c].had);
        end else begin
          v3_d[r][c] = V3_W'(totals_i[r-1][c].total) + V3_W'(totals_i[r][c].total)
                     + V3_W'(totals_i[r+1][c].total);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    v3_q <= v3_d;
  end

  // ==========================================================================
  // 3x3 sums and the frame of three blocks
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][COL_HI:COL_LO][SEED_SUM_W-1:0] s3_d;
  logic [FRAME_ROWS-1:WINDOW_LO][COL_HI:COL_LO][SEED_SUM_W-1:0] frame_q;

  always_comb begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int c = COL_LO; c <= COL_HI; c++) begin
        s3_d[r][c] = SEED_SUM_W'(v3_q[r][c]);
        if (c > 0) begin
          s3_d[r][c] = s3_d[r][c] + SEED_SUM_W'(v3_q[r][c-1]);
        end
        if (c < PHI - 1) begin
          s3_d[r][c] = s3_d[r][c] + SEED_SUM_W'(v3_q[r][c+1]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int f = WINDOW_LO; f < FRAME_ROWS - ROWS_PER_GROUP; f++) begin
      frame_q[f] <= frame_q[f+ROWS_PER_GROUP];
    end
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      frame_q[FRAME_ROWS-ROWS_PER_GROUP+r] <= s3_d[r];
    end
  end

  assign frame_o = frame_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int S3_MAX = 3 * 3 * 2 * ET_SAT;

  logic s3_over;

  always_comb begin
    s3_over = 1'b0;
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int c = COL_LO; c <= COL_HI; c++) begin
        s3_over |= s3_d[r][c] > SEED_SUM_W'(S3_MAX);
      end
    end
  end
`endif

  `DBK_ASSERT(s3_in_range_a, !s3_over, clk_i, rst_ni)

endmodule

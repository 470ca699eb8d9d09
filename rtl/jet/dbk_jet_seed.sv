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

  // ==========================================================================
  // Vertical maximum
  // ==========================================================================
  // verilog_format: off
  localparam int SPAN_LO = WINDOW_LO;
  localparam int SPAN_HI = WINDOW_HI - SPAN + 1;
  // verilog_format: on

  seed_key_t [WINDOW_HI:WINDOW_LO][COL_HI:COL_LO] frame_key;
  seed_key_t [SPAN_HI:SPAN_LO][COL_HI:COL_LO] span_d;
  seed_key_t [SPAN_HI:SPAN_LO][COL_HI:COL_LO] span_q;
  seed_key_t [ROWS_PER_GROUP-1:0][COL_HI:COL_LO] column_d;
  seed_key_t [ROWS_PER_GROUP-1:0][COL_HI:COL_LO] column_q;

  always_comb begin
    for (int f = WINDOW_LO; f <= WINDOW_HI; f++) begin
      for (int c = COL_LO; c <= COL_HI; c++) begin
        frame_key[f][c] = make_key(frame_q[f][c], FRAME_W'(f), PHI_W'(c));
      end
    end
  end

  always_comb begin
    for (int j = SPAN_LO; j <= SPAN_HI; j++) begin
      for (int c = COL_LO; c <= COL_HI; c++) begin
        span_d[j][c] = key_max(key_max(frame_key[j][c], frame_key[j+1][c]),
                               key_max(frame_key[j+2][c], frame_key[j+3][c]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    span_q <= span_d;
  end

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = COL_LO; c <= COL_HI; c++) begin
        column_d[i][c] = span_q[SEED_ROW+i-JET_HALF][c];
        for (int m = 1; m < NUM_COVER; m++) begin
          column_d[i][c] = key_max(column_d[i][c], span_q[SEED_ROW+i-JET_HALF+cover_offset(m)][c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    column_q <= column_d;
  end

  // ==========================================================================
  // Horizontal maximum
  // ==========================================================================
  // verilog_format: off
  localparam int HSPAN_LO = COL_LO;
  localparam int HSPAN_HI = COL_HI - SPAN + 1;
  // verilog_format: on

  seed_key_t [ROWS_PER_GROUP-1:0][HSPAN_HI:HSPAN_LO] hspan_d;
  seed_key_t [ROWS_PER_GROUP-1:0][HSPAN_HI:HSPAN_LO] hspan_q;
  seed_key_t [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0] own_q;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0] own_row_d;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0] own_row_q;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0] eligible_d;
  logic      [ROWS_PER_GROUP-1:0][     CORE_PHI-1:0] eligible_q;

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int j = HSPAN_LO; j <= HSPAN_HI; j++) begin
        hspan_d[i][j] = key_max(key_max(column_q[i][j], column_q[i][j+1]),
                                key_max(column_q[i][j+2], column_q[i][j+3]));
      end
      for (int c = 0; c < CORE_PHI; c++) begin
        own_row_d[i][c] = column_q[i][HALO+c].row_rank == ~FRAME_W'(SEED_ROW + i);
        eligible_d[i][c] = (column_q[i][HALO+c].sum >= threshold_i)
                         && (column_q[i][HALO+c].sum != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hspan_q    <= hspan_d;
    own_row_q  <= own_row_d;
    eligible_q <= eligible_d;
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        own_q[i][c] <= column_q[i][HALO+c];
      end
    end
  end

  // ==========================================================================
  // Seed flags
  // ==========================================================================
  // A position is a seed when the winner of its column window is itself and
  // that winner is at least every partial maximum of its row window.
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_d;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_q;

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        seed_d[i][c] = own_row_q[i][c] && eligible_q[i][c];
        for (int m = 0; m < NUM_COVER; m++) begin
          seed_d[i][c] = seed_d[i][c] &&
              (own_q[i][c] >= hspan_q[i][HALO+c-JET_HALF+cover_offset(m)]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    seed_q <= seed_d;
  end

  assign seed_o = seed_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT_KNOWN(threshold_known_a, threshold_i, clk_i, rst_ni)

endmodule

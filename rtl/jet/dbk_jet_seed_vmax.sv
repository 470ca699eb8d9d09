// ============================================================================
// dbk_jet_seed_vmax.sv : vertical maximum filter over a column slice
// ============================================================================

module dbk_jet_seed_vmax
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
#(
    parameter int COLS = (CORE_PHI + 2 * JET_HALF) / 2
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic [WINDOW_HI:WINDOW_LO][COLS-1:0][SEED_SUM_W-1:0] frame_i,
    output logic [ ROWS_PER_GROUP-1:0][COLS-1:0][SEED_SUM_W-1:0] sum_o,
    output logic [ ROWS_PER_GROUP-1:0][COLS-1:0][   FRAME_W-1:0] row_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Spans of four rows
  // ==========================================================================
  // verilog_format: off
  localparam int SPAN_LO = WINDOW_LO;
  localparam int SPAN_HI = WINDOW_HI - SPAN + 1;
  // verilog_format: on

  // Every key of a column has the same column rank, so the slice leaves it
  // at zero and the horizontal filter puts in the real one.
  seed_key_t [WINDOW_HI:WINDOW_LO][COLS-1:0] frame_key;
  seed_key_t [SPAN_HI:SPAN_LO][COLS-1:0] span_d;
  seed_key_t [SPAN_HI:SPAN_LO][COLS-1:0] span_q;

  always_comb begin
    for (int f = WINDOW_LO; f <= WINDOW_HI; f++) begin
      for (int c = 0; c < COLS; c++) begin
        frame_key[f][c] = make_key(frame_i[f][c], FRAME_W'(f), '0);
      end
    end
  end

  always_comb begin
    for (int j = SPAN_LO; j <= SPAN_HI; j++) begin
      for (int c = 0; c < COLS; c++) begin
        span_d[j][c] = key_max(key_max(frame_key[j][c], frame_key[j+1][c]),
                               key_max(frame_key[j+2][c], frame_key[j+3][c]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    span_q <= span_d;
  end

  // ==========================================================================
  // Column windows
  // ==========================================================================
  seed_key_t [ROWS_PER_GROUP-1:0][COLS-1:0]                 column_d;
  logic      [ROWS_PER_GROUP-1:0][COLS-1:0][SEED_SUM_W-1:0] sum_q;
  logic      [ROWS_PER_GROUP-1:0][COLS-1:0][   FRAME_W-1:0] row_q;

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < COLS; c++) begin
        column_d[i][c] = span_q[SEED_ROW+i-JET_HALF][c];
        for (int m = 1; m < NUM_COVER; m++) begin
          column_d[i][c] = key_max(column_d[i][c], span_q[SEED_ROW+i-JET_HALF+cover_offset(m)][c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < COLS; c++) begin
        sum_q[i][c] <= column_d[i][c].sum;
        row_q[i][c] <= ~column_d[i][c].row_rank;
      end
    end
  end

  assign sum_o = sum_q;
  assign row_o = row_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic winner_outside;

  always_comb begin
    winner_outside = 1'b0;
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < COLS; c++) begin
        winner_outside |= row_q[i][c] < FRAME_W'(SEED_ROW + i - JET_HALF);
        winner_outside |= row_q[i][c] > FRAME_W'(SEED_ROW + i + JET_HALF);
      end
    end
  end

  `DBK_ASSERT(winner_in_window_a, !winner_outside, clk_i, rst_ni)
`endif

endmodule

// ============================================================================
// dbk_jet_seed_flag.sv : seed flags from the window maxima
// ============================================================================

module dbk_jet_seed_flag
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    input  seed_key_t [ROWS_PER_GROUP-1:0][COL_HI-SPAN+1:COL_LO]                 hspan_i,
    input  logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0][SEED_SUM_W-1:0] own_sum_i,
    input  logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0]                 own_row_i,
    input  logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0]                 eligible_i,
    output logic      [ROWS_PER_GROUP-1:0][        CORE_PHI-1:0]                 seed_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Seed flags
  // ==========================================================================
  // A position is a seed when the winner of its column window is itself and
  // that winner is at least every partial maximum of its row window. The own
  // key is built from the position, which is the winner's key whenever the
  // winner is itself, and the flag is clear otherwise.
  seed_key_t [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] own_key;
  logic      [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_d;
  logic      [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_q;

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        own_key[i][c] = make_key(own_sum_i[i][c], FRAME_W'(SEED_ROW + i), PHI_W'(HALO + c));
        seed_d[i][c]  = own_row_i[i][c] && eligible_i[i][c];
        for (int m = 0; m < NUM_COVER; m++) begin
          seed_d[i][c] = seed_d[i][c] &&
              (own_key[i][c] >= hspan_i[i][HALO+c-JET_HALF+cover_offset(m)]);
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
`ifndef SYNTHESIS
  // Keys are unique, so two seeds never share a window
  logic seeds_too_close;

  always_comb begin
    seeds_too_close = 1'b0;
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        for (int k = i; k < ROWS_PER_GROUP && k <= i + JET_HALF; k++) begin
          for (int x = c - JET_HALF; x <= c + JET_HALF; x++) begin
            if (x >= 0 && x < CORE_PHI && (k > i || x > c)) begin
              seeds_too_close |= seed_q[i][c] && seed_q[k][x];
            end
          end
        end
      end
    end
  end
`endif

  `DBK_ASSERT(seeds_apart_a, !seeds_too_close, clk_i, rst_ni)

endmodule

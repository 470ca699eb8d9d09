// ============================================================================
// dbk_jet_tile.sv : seed, sum and pile-up term of each tile
// ============================================================================

module dbk_jet_tile
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          valid_i,
    input  logic       [ROWS_PER_GROUP-1:0][ CORE_PHI-1:0]                seed_i,
    input  logic       [ROWS_PER_GROUP-1:0][ CORE_PHI-1:0][JET_SUM_W-1:0] sum_i,
    input  logic       [ROWS_PER_GROUP-1:0][ CORE_PHI-1:0]                sat_i,
    input  logic                                                          pu_valid_i,
    input  logic       [ROWS_PER_GROUP-1:0][PU_TERM_W-1:0]                pu_i,
    output tile_pick_t [     JET_BATCH-1:0]                               pick_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Tile select
  // ==========================================================================
  tile_pick_t [JET_BATCH-1:0] pick_d;
  tile_pick_t [JET_BATCH-1:0] pick_q;

  // At most one seed per tile, so the select is a one-hot AND-OR.
  always_comb begin
    for (int t = 0; t < JET_BATCH; t++) begin
      pick_d[t] = '0;
      for (int i = 0; i < JET_TILE; i++) begin
        for (int x = 0; x < JET_TILE; x++) begin
          if (seed_i[i][JET_TILE*t+x]) begin
            pick_d[t].hit = 1'b1;
            pick_d[t].sat = pick_d[t].sat | sat_i[i][JET_TILE*t+x];
            pick_d[t].row = pick_d[t].row | TILE_W'(i);
            pick_d[t].col = pick_d[t].col | TILE_W'(x);
            pick_d[t].sum = pick_d[t].sum | sum_i[i][JET_TILE*t+x];
          end
        end
        if (|seed_i[i][JET_TILE*t+:JET_TILE]) begin
          pick_d[t].pu = pick_d[t].pu | pu_i[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pick_q <= pick_d;
  end

  assign pick_o = pick_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT(pu_aligned_a, valid_i |-> pu_valid_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic tile_seeds_onehot;

  always_comb begin
    tile_seeds_onehot = 1'b1;
    for (int t = 0; t < JET_BATCH; t++) begin
      logic [JET_TILE*JET_TILE-1:0] tile_seeds;
      for (int i = 0; i < JET_TILE; i++) begin
        tile_seeds[JET_TILE*i+:JET_TILE] = seed_i[i][JET_TILE*t+:JET_TILE];
      end
      tile_seeds_onehot &= $onehot0(tile_seeds);
    end
  end

  `DBK_ASSERT(one_seed_per_tile_a, valid_i |-> tile_seeds_onehot, clk_i, rst_ni)
`endif

endmodule

// ============================================================================
// dbk_egamma_tile.sv : e/gamma tile seed select and cluster energy
// ============================================================================

module dbk_egamma_tile
  import dbk_pkg::*;
  import dbk_egamma_pkg::*;
#(
    parameter eg_layer_e LAYER = EG_LAYER_EM
) (
    input logic clk_i,
    input logic rst_ni,

    // Seeds and sums at every core position
    input eg_ctl_t                                                                     ctl_i,
    input logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                                  seed_i,
    input logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                                  sat_i,
    input logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][   eg_types#(LAYER)::HAD9_W-1:0] had_i,
    input logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][                  EG_RING_W-1:0] ring_i,
    input logic    [  EG_QUAD_ROWS-1:0][  CORE_PHI:0][eg_types#(LAYER)::CLUSTER_W-1:0] quad_i,

    // One seed per tile
    output eg_ctl_t                                ctl_o,
    output eg_types#(LAYER)::tile_t [EG_BATCH-1:0] tile_o
);

  `include "dbk_assert.svh"

  localparam int CLUSTER_W = eg_types#(LAYER)::CLUSTER_W;

  function automatic logic [CLUSTER_W-1:0] max2(input logic [CLUSTER_W-1:0] a,
                                                input logic [CLUSTER_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Tile select
  // ==========================================================================
  // At most one seed lands in a tile, so every field is a one-hot AND-OR over
  // the four positions. The four quads of the seed are selected before the
  // maximum, which then runs once per tile.
  eg_types #(LAYER)::tile_t [EG_BATCH-1:0] tile_d;

  always_comb begin
    for (int t = 0; t < EG_TILE_ROWS; t++) begin
      for (int k = 0; k < EG_TILES_PER_ROW; k++) begin
        eg_types #(LAYER)::tile_t pick;
        logic [EG_TILE-1:0][EG_TILE-1:0][CLUSTER_W-1:0] quads;
        pick  = '0;
        quads = '0;
        for (int ds = 0; ds < EG_TILE; ds++) begin
          for (int dc = 0; dc < EG_TILE; dc++) begin
            int s;
            int c;
            s = EG_TILE * t + ds;
            c = EG_TILE * k + dc;
            if (seed_i[s][c]) begin
              pick.seed = 1'b1;
              pick.sat  = pick.sat | sat_i[s][c];
              pick.row  = pick.row | EG_TILE_POS_W'(ds);
              pick.col  = pick.col | EG_TILE_POS_W'(dc);
              pick.had  = pick.had | had_i[s][c];
              pick.ring = pick.ring | ring_i[s][c];
              for (int i = 0; i < EG_TILE; i++) begin
                for (int j = 0; j < EG_TILE; j++) begin
                  quads[i][j] = quads[i][j] | quad_i[s+i][c+j];
                end
              end
            end
          end
        end
        pick.energy = max2(max2(quads[0][0], quads[0][1]), max2(quads[1][0], quads[1][1]));
        tile_d[t*EG_TILES_PER_ROW+k] = pick;
      end
    end
  end

  eg_types #(LAYER)::tile_t [EG_BATCH-1:0] tile_q;

  always_ff @(posedge clk_i) begin
    tile_q <= tile_d;
  end

  assign tile_o = tile_q;

  // ==========================================================================
  // Batch control
  // ==========================================================================
  eg_ctl_t [EG_TILE_STAGES-1:0] ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q[0] <= ctl_i;
      for (int g = 1; g < EG_TILE_STAGES; g++) begin
        ctl_q[g] <= ctl_q[g-1];
      end
    end
  end

  assign ctl_o = ctl_q[EG_TILE_STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [EG_TILE_ROWS-1:0][EG_TILES_PER_ROW-1:0] tile_multiple;

  always_comb begin
    for (int t = 0; t < EG_TILE_ROWS; t++) begin
      for (int k = 0; k < EG_TILES_PER_ROW; k++) begin
        int seeds;
        seeds = 0;
        for (int ds = 0; ds < EG_TILE; ds++) begin
          for (int dc = 0; dc < EG_TILE; dc++) begin
            seeds += int'(seed_i[EG_TILE*t+ds][EG_TILE*k+dc]);
          end
        end
        tile_multiple[t][k] = seeds > 1;
      end
    end
  end

  `DBK_ASSERT(one_seed_per_tile_a, ctl_i.valid |-> (tile_multiple == '0), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(ctl_known_a, ctl_o.valid, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(tile_known_a, ctl_o.valid ? tile_o : '0, clk_i, rst_ni)

endmodule

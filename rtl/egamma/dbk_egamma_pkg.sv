// ============================================================================
// dbk_egamma_pkg.sv : electron/photon finder widths and row types
// ============================================================================

package dbk_egamma_pkg;

  import dbk_pkg::*;

  // --------------------------------------------------------------------------
  // Sum widths
  // --------------------------------------------------------------------------
  localparam int EG_PAIR_W = ET_W + 1;
  localparam int EG_CLUSTER_W = ET_W + 2;
  localparam int EG_HAD3_W = ET_W + 2;
  localparam int EG_HAD9_W = $clog2(9 * ET_SAT + 1);
  localparam int EG_TOT5_W = $clog2(5 * 2 * ET_SAT + 1);
  localparam int EG_OUTER_W = $clog2(2 * 2 * ET_SAT + 1);
  localparam int EG_RING_W = $clog2(16 * 2 * ET_SAT + 1);
  localparam int EG_FRAC_W = 8;
  localparam int EG_FRAC_SHIFT = 7;
  localparam int EG_PROD_W = EG_CLUSTER_W + EG_FRAC_W;
  localparam int EG_CMP_W = EG_RING_W + EG_FRAC_SHIFT;

  // --------------------------------------------------------------------------
  // Window geometry
  // --------------------------------------------------------------------------
  // Array rows and columns either side of a seed used by the 5x5 ring
  localparam int EG_REACH = 2;
  localparam int EG_WIN_ROWS = ROWS_PER_GROUP + 2 * EG_REACH;
  localparam int EG_TILE_ROWS = ROWS_PER_GROUP / EG_TILE;
  // Group whose rows complete the windows of core group 0
  localparam int EG_FIRST_GROUP = FIRST_CORE_GROUP + 1;

  // Last cluster batch, cycles after the first row group of the stream
  localparam int EG_LAST_BATCH_DELAY = CORE_GROUPS + 7;

  // --------------------------------------------------------------------------
  // Per-column quantities of one array row, core columns only
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [ET_W-1:0]       em;
    logic                  beats_row;
    logic [ET_W-1:0]       em_max3;
    logic [EG_HAD3_W-1:0]  had3;
    logic [EG_TOT5_W-1:0]  tot5;
    logic [EG_OUTER_W-1:0] outer;
    logic                  sat3;
  } eg_column_t;

  // Pair p holds em[c] + em[c+1] for array column c = HALO - 1 + p
  typedef struct packed {
    eg_column_t [CORE_PHI-1:0]        column;
    logic [CORE_PHI:0][EG_PAIR_W-1:0] pair;
  } eg_row_t;

  typedef struct packed {
    logic [ET_W-1:0]      seed_threshold;
    logic [EG_FRAC_W-1:0] had_fraction;
    logic [EG_FRAC_W-1:0] iso_fraction;
  } eg_cfg_t;

endpackage

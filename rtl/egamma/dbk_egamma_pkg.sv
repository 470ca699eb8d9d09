// ============================================================================
// dbk_egamma_pkg.sv : electron/photon finder widths and row types
// ============================================================================

package dbk_egamma_pkg;

  import dbk_pkg::*;

  // --------------------------------------------------------------------------
  // Sum widths
  // --------------------------------------------------------------------------
  localparam int EG_HAD3_W = ET_W + 2;
  localparam int EG_HAD9_W = $clog2(9 * ET_SAT + 1);
  localparam int EG_TOT5_W = $clog2(5 * 2 * ET_SAT + 1);
  localparam int EG_OUTER_W = $clog2(2 * 2 * ET_SAT + 1);
  localparam int EG_RING_W = $clog2(16 * 2 * ET_SAT + 1);
  localparam int EG_FRAC_W = 8;
  localparam int EG_FRAC_SHIFT = 7;
  localparam int EG_CMP_W = EG_RING_W + EG_FRAC_SHIFT;

  // --------------------------------------------------------------------------
  // Window geometry
  // --------------------------------------------------------------------------
  // Array rows and columns either side of a seed used by the 5x5 ring
  localparam int EG_REACH = 2;
  localparam int EG_WIN_ROWS = ROWS_PER_GROUP + 2 * EG_REACH;
  localparam int EG_TILE_ROWS = ROWS_PER_GROUP / EG_TILE;
  localparam int EG_TILE_POS_W = $clog2(EG_TILE);
  localparam int EG_QUAD_ROWS = ROWS_PER_GROUP + 1;
  // Groups whose rows complete the windows of the first and last core group
  localparam int EG_FIRST_GROUP = FIRST_CORE_GROUP + 1;
  localparam int EG_LAST_GROUP = EG_FIRST_GROUP + CORE_GROUPS - 1;
  localparam int EG_BATCH_W = $clog2(CORE_GROUPS + 1);

  // --------------------------------------------------------------------------
  // Pipeline
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int EG_WINDOW_STAGES = 1;  // row quantities into the line buffer
  localparam int EG_SEED_STAGES   = 1;  // 3x3 maxima beside the window sums
  localparam int EG_TILE_STAGES   = 1;  // tile select and cluster energy
  localparam int EG_CUT_STAGES    = 3;  // products, cuts, candidates
  // verilog_format: on

  // Last cluster batch, cycles after the first row group of the stream
  localparam int EG_LAST_BATCH_DELAY = EG_LAST_GROUP + EG_WINDOW_STAGES + EG_SEED_STAGES +
      EG_TILE_STAGES + EG_CUT_STAGES;

  // --------------------------------------------------------------------------
  // Finder layer: EM for electrons and photons, tower total for taus
  // --------------------------------------------------------------------------
  typedef enum logic {
    EG_LAYER_EM,
    EG_LAYER_TOTAL
  } eg_layer_e;

  // --------------------------------------------------------------------------
  // Types of one finder layer
  // --------------------------------------------------------------------------
  // The class only holds types. The hadronic fields of the total layer keep
  // one constant bit, because a packed struct member cannot be empty.
  // verilator lint_off DECLFILENAME
  class eg_types #(
      eg_layer_e LAYER = EG_LAYER_EM
  );
    // verilog_format: off
    localparam bit EM        = (LAYER == EG_LAYER_EM);
    localparam int VALUE_W   = EM ? ET_W : TOTAL_W;
    localparam int PAIR_W    = VALUE_W + 1;
    localparam int CLUSTER_W = VALUE_W + 2;
    localparam int HAD3_W    = EM ? EG_HAD3_W : 1;
    localparam int HAD9_W    = EM ? EG_HAD9_W : 1;
    // verilog_format: on

    // Per-column quantities of one array row, core columns only. The em
    // fields hold the tower total in the total layer.
    typedef struct packed {
      logic [VALUE_W-1:0]    em;
      logic                  beats_row;
      logic [VALUE_W-1:0]    em_max3;
      logic [HAD3_W-1:0]     had3;
      logic [EG_TOT5_W-1:0]  tot5;
      logic [EG_OUTER_W-1:0] outer;
      logic                  sat3;
    } column_t;

    // Pair p holds value[c] + value[c+1] for array column c = HALO - 1 + p
    typedef struct packed {
      column_t [CORE_PHI-1:0]        column;
      logic [CORE_PHI:0][PAIR_W-1:0] pair;
    } row_t;

    // Seed of one 2x2 tile, with its row and column inside the tile
    typedef struct packed {
      logic                     seed;
      logic                     sat;
      logic [EG_TILE_POS_W-1:0] row;
      logic [EG_TILE_POS_W-1:0] col;
      logic [HAD9_W-1:0]        had;
      logic [EG_RING_W-1:0]     ring;
      logic [CLUSTER_W-1:0]     energy;
    } tile_t;
  endclass
  // verilator lint_on DECLFILENAME

  typedef eg_types#(EG_LAYER_EM)::column_t eg_column_t;
  typedef eg_types#(EG_LAYER_EM)::row_t eg_row_t;
  typedef eg_types#(EG_LAYER_EM)::tile_t eg_tile_t;

  // --------------------------------------------------------------------------
  // Batch control and tile candidates
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic [EG_BATCH_W-1:0] batch;
  } eg_ctl_t;

  typedef struct packed {
    logic [ET_W-1:0]      seed_threshold;
    logic [EG_FRAC_W-1:0] had_fraction;
    logic [EG_FRAC_W-1:0] iso_fraction;
  } eg_cfg_t;

  typedef struct packed {
    logic [TOTAL_W-1:0]   seed_threshold;
    logic [EG_FRAC_W-1:0] iso_fraction;
  } tau_cfg_t;

endpackage

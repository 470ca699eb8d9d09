// ============================================================================
// dbk_jet_pkg.sv : jet finder types, frame geometry and stages
// ============================================================================

package dbk_jet_pkg;

  import dbk_pkg::*;

  // --------------------------------------------------------------------------
  // Row frame
  // --------------------------------------------------------------------------
  // A batch is built from three row groups: the one before the seed group,
  // the seed group and the one after it, twelve frame rows in all.
  // verilog_format: off
  localparam int FRAME_GROUPS = 3;
  localparam int FRAME_ROWS   = FRAME_GROUPS * ROWS_PER_GROUP;
  localparam int FRAME_W      = $clog2(FRAME_ROWS);
  localparam int SEED_ROW     = ROWS_PER_GROUP;
  localparam int WINDOW_LO    = SEED_ROW - JET_HALF;
  localparam int WINDOW_HI    = SEED_ROW + ROWS_PER_GROUP - 1 + JET_HALF;
  localparam int COL_LO       = HALO - JET_HALF;
  localparam int COL_HI       = HALO + CORE_PHI - 1 + JET_HALF;
  localparam int TILE_W       = $clog2(JET_TILE);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Window maxima from overlapping spans of four
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int SPAN      = 4;
  localparam int NUM_COVER = (JET_WINDOW - 1) / SPAN + 1;
  // verilog_format: on

  function automatic int cover_offset(input int index);
    cover_offset = (SPAN * index < JET_WINDOW - SPAN) ? SPAN * index : JET_WINDOW - SPAN;
  endfunction

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int V3_W    = $clog2(3 * 2 * ET_SAT + 1);
  localparam int STRIP_W = $clog2(JET_WINDOW * 2 * ET_SAT + 1);
  localparam int DIFF_W  = ((JET_SUM_W > PU_TERM_W) ? JET_SUM_W : PU_TERM_W) + 1;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Pipeline
  // --------------------------------------------------------------------------
  // The batch of core row group k is formed while group k + 2 arrives.
  // verilog_format: off
  localparam int SEED_LAG_GROUPS   = 2;
  localparam int FIRST_BATCH_GROUP = 1 + SEED_LAG_GROUPS;
  localparam int LAST_BATCH_GROUP  = FIRST_BATCH_GROUP + CORE_GROUPS - 1;
  localparam int SEED_STAGES       = 6;
  localparam int SUM_STAGES        = 2;
  localparam int PICK_STAGES       = 1;
  localparam int CAND_STAGES       = 1;
  localparam int SUM_TAP           = SEED_STAGES - SUM_STAGES;
  localparam int TOTAL_TAPS        = SUM_TAP + FRAME_GROUPS;
  localparam int JET_STAGES        = SEED_STAGES + PICK_STAGES + CAND_STAGES;
  // verilog_format: on

  // A batch leaves JET_STAGES cycles after its row group arrives. The last
  // batch belongs to the flush group.
  localparam int JET_LAST_BATCH_DELAY = LAST_BATCH_GROUP + JET_STAGES;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic               sat;
    logic [TOTAL_W-1:0] total;
  } total_t;

  typedef total_t [PHI-1:0] total_row_t;
  typedef total_row_t [ROWS_PER_GROUP-1:0] total_group_t;

  // Larger key wins. Frame row and column order positions as the raster
  // index does, so their inverses break ties towards the smaller index.
  typedef struct packed {
    logic [SEED_SUM_W-1:0] sum;
    logic [FRAME_W-1:0]    row_rank;
    logic [PHI_W-1:0]      col_rank;
  } seed_key_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic [GROUP_W-1:0] tile_row;
  } batch_ctl_t;

  typedef struct packed {
    logic                 hit;
    logic                 sat;
    logic [TILE_W-1:0]    row;
    logic [TILE_W-1:0]    col;
    logic [JET_SUM_W-1:0] sum;
    logic [PU_TERM_W-1:0] pu;
  } tile_pick_t;

  function automatic seed_key_t key_max(input seed_key_t a, input seed_key_t b);
    key_max = (a > b) ? a : b;
  endfunction

  function automatic seed_key_t make_key(
      input logic [SEED_SUM_W-1:0] sum, input logic [FRAME_W-1:0] row, input logic [PHI_W-1:0] col);
    make_key.sum      = sum;
    make_key.row_rank = ~row;
    make_key.col_rank = ~col;
  endfunction

endpackage

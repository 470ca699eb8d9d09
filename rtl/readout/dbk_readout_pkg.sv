// ============================================================================
// dbk_readout_pkg.sv : readout sizes, descriptor and field positions
// ============================================================================

package dbk_readout_pkg;

  import dbk_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int WINDOW_W        = 2;
  localparam int LOST_W          = 12;
  localparam int DERAND_IDX_W    = $clog2(DERAND_SLOTS);
  localparam int DERAND_CNT_W    = $clog2(DERAND_SLOTS + 1);
  localparam int DERAND_ROWS     = DERAND_SLOTS * MAX_WINDOW;
  localparam int DERAND_ADDR_W   = $clog2(DERAND_ROWS);
  localparam int REC_IDX_W       = $clog2(MAX_WINDOW + 1);
  localparam int REC_WORD_W      = $clog2(RECORD_WORDS);
  localparam int MAX_WINDOW_SPAN = 2;
  localparam int LB_ADDR_W       = $clog2(LATENCY_ROWS);
  localparam int REC_TAG_W       = REC_SEQ_LSB + SEQ_W;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Event header words
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int HDR0_EVENT_LSB = 0;
  localparam int HDR0_BCN_LSB   = 32;
  localparam int HDR0_PRE_LSB   = 48;
  localparam int HDR0_POST_LSB  = 50;
  localparam int HDR0_LOST_LSB  = 52;
  localparam int HDR1_ORBIT_LSB = 0;
  localparam int HDR1_SEQ_LSB   = 32;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Event descriptor
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [EVENT_W-1:0]  event_num;
    logic [LOST_W-1:0]   lost;
    logic [WINDOW_W-1:0] pre;
    logic [WINDOW_W-1:0] post;
    logic [BCN_W-1:0]    bcn;
    logic [ORBIT_W-1:0]  orbit;
    logic [SEQ_W-1:0]    seq;
  } ro_desc_t;

  // First derandomizer row of a slot
  function automatic logic [DERAND_ADDR_W-1:0] slot_first_row(input logic [DERAND_IDX_W-1:0] slot);
    return DERAND_ADDR_W'(slot) * DERAND_ADDR_W'(MAX_WINDOW);
  endfunction

endpackage

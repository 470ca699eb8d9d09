// ============================================================================
// dbk_pkg.sv : shared parameters, types and frame layouts
// ============================================================================

`ifndef DBK_CORE_ETA
`define DBK_CORE_ETA 16
`endif
`ifndef DBK_CORE_PHI
`define DBK_CORE_PHI 32
`endif
`ifndef DBK_JET_WINDOW
`define DBK_JET_WINDOW 9
`endif
`ifndef DBK_NUM_OBJECTS
`define DBK_NUM_OBJECTS 16
`endif

package dbk_pkg;

  // --------------------------------------------------------------------------
  // Build parameters
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int CORE_ETA    = `DBK_CORE_ETA;
  localparam int CORE_PHI    = `DBK_CORE_PHI;
  localparam int JET_WINDOW  = `DBK_JET_WINDOW;
  localparam int NUM_OBJECTS = `DBK_NUM_OBJECTS;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Tower array
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int HALO          = 4;
  localparam int ETA           = CORE_ETA + 2 * HALO;
  localparam int PHI           = CORE_PHI + 2 * HALO;
  localparam int NUM_TOWERS    = ETA * PHI;
  localparam int PHI_W         = $clog2(PHI);
  localparam int JET_HALF      = (JET_WINDOW - 1) / 2;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Link frames
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int WORD_W          = 64;
  localparam int WORDS_PER_FRAME = 9;
  localparam int TOWERS_PER_WORD = 3;
  localparam int TOWERS_PER_LANE = WORDS_PER_FRAME * TOWERS_PER_WORD;
  localparam int NUM_LANES       = (NUM_TOWERS + TOWERS_PER_LANE - 1) / TOWERS_PER_LANE;
  localparam int WORD_IDX_W      = 4;
  localparam int RAW_W           = 10;
  localparam int SLOT_W          = 2 * RAW_W;
  localparam int NIBBLE_LSB      = 60;
  localparam int NIBBLE_W        = WORD_W - NIBBLE_LSB;
  localparam int LINK_BCN_W      = 8;
  localparam int TAG_WORD_HI     = 3;
  localparam int TAG_WORD_LO     = 4;

  localparam logic [11:0] LINK_MARKER = 12'hA5C;
  localparam logic [15:0] CRC_INIT    = 16'hFFFF;
  localparam logic [15:0] CRC_POLY    = 16'h1021;
  // verilog_format: on

  typedef logic [WORD_W-1:0] lane_word_t;
  typedef logic [NUM_LANES-1:0] lane_mask_t;

  // --------------------------------------------------------------------------
  // Timing tags
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int BCN_W           = 12;
  localparam int ORBIT_W         = 32;
  localparam int SEQ_W           = 9;
  localparam int EVENT_W         = 32;
  localparam int PHASE_W         = 4;
  localparam int CROSSING_CYCLES = 9;
  // verilog_format: on

  typedef struct packed {
    logic [BCN_W-1:0]   bcn;
    logic [ORBIT_W-1:0] orbit;
    logic [SEQ_W-1:0]   seq;
  } xing_tag_t;

  // --------------------------------------------------------------------------
  // Calibrated towers
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int              ET_W    = 10;
  localparam int              TOTAL_W = ET_W + 1;
  localparam logic [ET_W-1:0] ET_SAT  = '1;
  // verilog_format: on

  typedef struct packed {
    logic            valid;
    logic [ET_W-1:0] had;
    logic [ET_W-1:0] em;
  } tower_t;

  // verilog_format: off
  localparam int ROWS_PER_GROUP   = 4;
  localparam int NUM_GROUPS       = ETA / ROWS_PER_GROUP;
  localparam int GROUP_W          = $clog2(NUM_GROUPS + 1);
  localparam int CORE_GROUPS      = CORE_ETA / ROWS_PER_GROUP;
  localparam int FIRST_CORE_GROUP = HALO / ROWS_PER_GROUP;
  localparam int LAST_CORE_GROUP  = FIRST_CORE_GROUP + CORE_GROUPS - 1;
  // verilog_format: on

  typedef tower_t [PHI-1:0] tower_row_t;
  typedef tower_row_t [ROWS_PER_GROUP-1:0] row_group_t;
  typedef tower_row_t [ETA-1:0] tower_array_t;

  // --------------------------------------------------------------------------
  // Trigger objects
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int                  OBJ_ET_W   = 16;
  localparam int                  OBJ_ETA_W  = 4;
  localparam int                  OBJ_PHI_W  = 5;
  localparam logic [OBJ_ET_W-1:0] OBJ_ET_MAX = '1;
  // verilog_format: on

  typedef struct packed {
    logic [3:0]           reserved;
    logic                 valid;
    logic                 iso;
    logic                 sat;
    logic [OBJ_ETA_W-1:0] eta;
    logic [OBJ_PHI_W-1:0] phi;
    logic [OBJ_ET_W-1:0]  et;
  } obj_t;

  // verilog_format: off
  localparam int JET_TILE          = 4;
  localparam int EG_TILE           = 2;
  localparam int JET_TILES_PER_ROW = CORE_PHI / JET_TILE;
  localparam int EG_TILES_PER_ROW  = CORE_PHI / EG_TILE;
  localparam int NUM_JET_TILES     = (CORE_ETA / JET_TILE) * JET_TILES_PER_ROW;
  localparam int NUM_EG_TILES      = (CORE_ETA / EG_TILE) * EG_TILES_PER_ROW;
  localparam int JET_BATCH         = NUM_JET_TILES / CORE_GROUPS;
  localparam int EG_BATCH          = NUM_EG_TILES / CORE_GROUPS;
  // verilog_format: on

  // Jet sums before and after pile-up subtraction, full width
  // verilog_format: off
  localparam int JET_SUM_W  = $clog2(JET_WINDOW * JET_WINDOW * 2 * ET_SAT + 1);
  localparam int SEED_SUM_W = $clog2(3 * 3 * 2 * ET_SAT + 1);
  // verilog_format: on

  typedef struct packed {
    logic [JET_SUM_W-1:0] et_sub;
    obj_t                 obj;
  } jet_cand_t;

  // verilog_format: off
  typedef obj_t [JET_BATCH-1:0]   jet_batch_t;
  typedef obj_t [EG_BATCH-1:0]    eg_batch_t;
  typedef obj_t [NUM_OBJECTS-1:0] obj_list_t;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Pile-up
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int PU_SUM_W   = 17;
  localparam int RECIP_W    = 17;
  localparam int RHO_W      = 20;
  localparam int PU_TERM_W  = 20;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Energy sums
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int SUM_W          = 16;
  localparam int TRIG_W         = 12;
  localparam int TRIG_SHIFT     = 11;
  localparam int HT_THRESHOLD_W = 18;
  // verilog_format: on

  typedef struct packed {
    logic                    ey_sat;
    logic                    ex_sat;
    logic                    ht_sat;
    logic                    et_sat;
    logic signed [SUM_W-1:0] ey;
    logic signed [SUM_W-1:0] ex;
    logic [SUM_W-1:0]        ht;
    logic [SUM_W-1:0]        et;
  } sums_t;

  // --------------------------------------------------------------------------
  // Output lanes and readout record
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int          NUM_OUT_LANES      = 4;
  localparam logic [11:0] OUT_MARKER         = 12'h5CA;
  localparam int          OUT_SLOTS_PER_LANE = 14;
  localparam int          OUT_JET_SLOT       = 0;
  localparam int          OUT_EG_SLOT        = 16;
  localparam int          OUT_SUM_SLOT       = 32;
  localparam int          OUT_FAIL_SLOT      = 35;
  localparam int          OUT_TAU_SLOT       = 37;

  // Output frame header, word 0
  localparam int OUT_HDR_MARKER_LSB = 52;
  localparam int OUT_HDR_LANE_LSB   = 50;
  localparam int OUT_HDR_BCN_LSB    = 38;
  localparam int OUT_HDR_ORBIT_LSB  = 6;
  localparam int OUT_HDR_FAIL_BIT   = 5;
  localparam int OUT_HDR_SAT_BIT    = 4;

  // Every crossing of an event window sends the base words, and the
  // triggered crossing also sends the tau words.
  localparam int REC_BASE_WORDS = 20;
  localparam int REC_TAU_WORDS  = 8;
  localparam int RECORD_WORDS   = REC_BASE_WORDS + REC_TAU_WORDS;
  localparam int RECORD_W       = RECORD_WORDS * WORD_W;
  localparam int REC_FAIL_WORD  = 1;
  localparam int REC_SUM_WORD   = 2;
  localparam int REC_JET_WORD   = 3;
  localparam int REC_EG_WORD    = 11;
  localparam int REC_FLAG_WORD  = REC_BASE_WORDS - 1;
  localparam int REC_TAU_WORD   = REC_BASE_WORDS;

  // Record word 19
  localparam int REC_FLAG_JET_SAT_BIT = 4;
  localparam int REC_FLAG_EG_SAT_BIT  = 5;
  localparam int REC_FLAG_TAU_SAT_BIT = 6;

  // Record word 0
  localparam int REC_BCN_LSB   = 0;
  localparam int REC_ORBIT_LSB = 12;
  localparam int REC_SEQ_LSB   = 44;
  // verilog_format: on

  typedef logic [RECORD_W-1:0] record_t;

  // verilog_format: off
  localparam int EVENT_HEADER_WORDS = 2;
  localparam int MAX_WINDOW         = 3;
  localparam int DERAND_SLOTS       = 16;
  localparam int BUSY_FREE_SLOTS    = 4;
  localparam int LATENCY_ROWS       = 512;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Configuration ranges
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int ALIGN_LATENCY_MIN = 28;
  localparam int ALIGN_LATENCY_MAX = 34;
  localparam int L1_LATENCY_MIN    = 16;
  localparam int L1_LATENCY_MAX    = 500;
  localparam int ORBIT_LENGTH_MIN  = 16;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Run states
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RUN_IDLE     = 2'd0,
    RUN_STARTING = 2'd1,
    RUN_RUNNING  = 2'd2,
    RUN_STOPPING = 2'd3
  } run_state_e;

  // --------------------------------------------------------------------------
  // Internal register bus
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int REG_ADDR_W = 20;
  localparam int REG_DATA_W = 32;
  localparam int BYTE_W     = 8;
  localparam int REG_STRB_W = REG_DATA_W / BYTE_W;
  // verilog_format: on

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic [REG_STRB_W-1:0] strb;
  } reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic                  error;
    logic [REG_DATA_W-1:0] rdata;
  } reg_rsp_t;

  function automatic logic [REG_DATA_W-1:0] expand_strobe(input logic [REG_STRB_W-1:0] strb);
    for (int b = 0; b < REG_STRB_W; b++) begin
      expand_strobe[b*BYTE_W+:BYTE_W] = {BYTE_W{strb[b]}};
    end
  endfunction

  // Field list of a parameterized register block
  localparam int REG_WIDTH_W = $clog2(REG_DATA_W + 1);

  typedef struct packed {
    logic [REG_ADDR_W-1:0]  addr;
    logic [REG_WIDTH_W-1:0] width;
    logic                   sign;
    logic [REG_DATA_W-1:0]  reset;
  } reg_field_t;

  typedef struct packed {
    logic [REG_ADDR_W-1:0] first;
    logic [REG_ADDR_W-1:0] last;
  } reg_range_t;

  // --------------------------------------------------------------------------
  // CRC-16/CCITT, MSB first
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int CRC_W    = 16;
  localparam int CRC_IN_W = CRC_W + WORD_W;

  typedef logic [CRC_IN_W-1:0] crc_taps_t;
  typedef crc_taps_t [CRC_W-1:0] crc_matrix_t;
  // verilog_format: on

  // Bit-serial reference, evaluated only at elaboration
  function automatic logic [CRC_W-1:0] crc16_serial(input logic [CRC_W-1:0] crc,
                                                    input lane_word_t data, input int bits);
    logic [CRC_W-1:0] next;
    next = crc;
    for (int b = bits - 1; b >= 0; b--) begin
      next = {next[CRC_W-2:0], 1'b0} ^ ((next[CRC_W-1] ^ data[b]) ? CRC_POLY : '0);
    end
    return next;
  endfunction

  // Row i marks the bits of {data, crc} whose XOR gives bit i of the CRC after
  // the top `bits` data bits have been shifted in `words` times
  function automatic crc_matrix_t crc16_matrix(input int bits, input int words);
    crc_matrix_t             taps;
    logic        [CRC_W-1:0] column;
    lane_word_t              data;
    taps = '0;
    for (int j = 0; j < CRC_IN_W; j++) begin
      column = '0;
      data   = '0;
      if (j < CRC_W) begin
        column[j] = 1'b1;
      end else begin
        data[j-CRC_W] = 1'b1;
      end
      for (int w = 0; w < words; w++) begin
        column = crc16_serial(column, data, bits);
      end
      for (int i = 0; i < CRC_W; i++) begin
        taps[i][j] = column[i];
      end
    end
    return taps;
  endfunction

  localparam crc_matrix_t CRC_TAPS_64 = crc16_matrix(WORD_W, 1);
  localparam crc_matrix_t CRC_TAPS_60 = crc16_matrix(NIBBLE_LSB, 1);

  // Every CRC in the design goes through this one parallel form
  function automatic logic [CRC_W-1:0] crc16_apply(
      input crc_matrix_t taps, input logic [CRC_W-1:0] crc, input lane_word_t data);
    crc_taps_t inputs;
    inputs = {data, crc};
    for (int i = 0; i < CRC_W; i++) begin
      crc16_apply[i] = ^(taps[i] & inputs);
    end
  endfunction

  function automatic logic [CRC_W-1:0] crc16_word64(input logic [CRC_W-1:0] crc,
                                                    input lane_word_t data);
    return crc16_apply(CRC_TAPS_64, crc, data);
  endfunction

  // Bits [63:60] carry the overhead nibble and are left out
  function automatic logic [CRC_W-1:0] crc16_word60(input logic [CRC_W-1:0] crc,
                                                    input lane_word_t data);
    return crc16_apply(CRC_TAPS_60, crc, data);
  endfunction

  // --------------------------------------------------------------------------
  // Tower map
  // --------------------------------------------------------------------------
  function automatic int tower_index(input int lane, input int word, input int slot);
    tower_index = TOWERS_PER_LANE * lane + TOWERS_PER_WORD * word + slot;
  endfunction

endpackage

// ============================================================================
// tb_pkg.sv : top-level testbench models, checkers and logs
// ============================================================================

package tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dbk_pkg::*;
  import dbk_reg_pkg::*;

  // --------------------------------------------------------------------------
  // Clock and bookkeeping
  // --------------------------------------------------------------------------
  localparam int CLK_PERIOD_PS = 2778;
  localparam int CLK_FIRST_PS = 1389;
  localparam int RING_CYCLES = 64;
  localparam int SEQ_COUNT = 512;
  localparam int MAX_REPORTED = 40;
  localparam int OUT_WORDS = NUM_OUT_LANES * WORDS_PER_FRAME;
  localparam int CRC_CHECK = 16'h29B1;
  localparam logic [15:0] TB_CRC_POLY = 16'h1021;
  localparam int LATENCY_LIMIT = 45;
  localparam int STALL_CYCLES = 200;
  localparam int SAFE_WORD = 1;

  // Reads after a lock that find no slot, up to the first delivery, that are
  // unlocked crossings
  localparam int PRELOCK_READS = 2;

  // Receiver states as LANE_STATUS reads them
  localparam int LANE_HUNT = 0;
  localparam int LANE_VERIFY = 1;
  localparam int LANE_LOCKED = 2;

  // Lane statuses of a crossing, in the order of their precedence
  localparam int STATUS_UNLOCKED = 2;
  localparam int STATUS_ALIGN = 3;
  localparam int STATUS_BCN = 4;
  localparam int STATUS_MARKER = 5;
  localparam int STATUS_CRC = 6;
  localparam int STATUS_GOOD = 7;

  // Frame outcomes of the frame-level lane receiver
  typedef enum int {
    OUTCOME_UNFRAMED,
    OUTCOME_REJECTED,
    OUTCOME_COUNTED,
    OUTCOME_FELL,
    OUTCOME_LOCKED,
    OUTCOME_KEPT,
    OUTCOME_DROPPED
  } frame_outcome_t;

  typedef logic [WORDS_PER_FRAME-1:0][WORD_W-1:0] frame_t;
  typedef logic [NUM_OUT_LANES-1:0][WORD_W-1:0] out_word_t;

  typedef struct packed {
    logic [BCN_W-1:0]     bcn_offset;
    logic [5:0]           align_latency;
    logic [SEQ_W-1:0]     l1_latency;
    logic [1:0]           pre;
    logic [1:0]           post;
    logic [NUM_LANES-1:0] lane_enable;
  } phys_t;

  typedef struct {
    longint                           cycle;
    int                               data_bcn;
    longint                           data_orbit;
    logic [OUT_WORDS-1:0][WORD_W-1:0] words;
  } out_frame_t;

  typedef struct {
    longint event_number;
    int     seq_t;
    int     data_bcn;
    longint data_orbit;
    int     pre;
    int     post;
    longint cycle;
    int     window_bcn[3];
    longint window_orbit[3];
  } accept_t;

  longint cycle = 0;
  int error_count = 0;
  int tb_fd = 0;
  int timing_fd = 0;
  int links_fd = 0;
  int apb_fd = 0;
  int reset_fd = 0;
  int out_fd = 0;
  int ro_fd = 0;

  // Core cycle of the last clk_i rising edge at or before time t
  function automatic longint cycle_at(longint t);
    if (t < CLK_FIRST_PS) return 0;
    return (t - CLK_FIRST_PS) / CLK_PERIOD_PS;
  endfunction

  function automatic void note(string text);
    $fdisplay(tb_fd, "%0d %s", cycle, text);
  endfunction

  function automatic void fail(string text);
    error_count++;
    if (error_count <= MAX_REPORTED) begin
      $display("ERROR cycle %0d: %s", cycle, text);
      $fdisplay(tb_fd, "%0d ERROR %s", cycle, text);
    end
  endfunction

  // --------------------------------------------------------------------------
  // CRC-16/CCITT, byte table
  // --------------------------------------------------------------------------
  logic [15:0] crc_table[256];

  function automatic void crc_build_table();
    logic [15:0] remainder;
    for (int value = 0; value < 256; value++) begin
      remainder = 16'(value) << 8;
      for (int b = 0; b < 8; b++) begin
        remainder = remainder[15] ? ((remainder << 1) ^ TB_CRC_POLY) : (remainder << 1);
      end
      crc_table[value] = remainder;
    end
  endfunction

  function automatic logic [15:0] crc_byte(logic [15:0] crc, logic [7:0] data);
    return {crc[7:0], 8'h00} ^ crc_table[crc[15:8]^data];
  endfunction

  function automatic logic [15:0] crc_self_test();
    logic [15:0] crc;
    string text;
    text = "123456789";
    crc  = CRC_INIT;
    for (int i = 0; i < text.len(); i++) crc = crc_byte(crc, text[i]);
    return crc;
  endfunction

  // Words 0 to 4 whole, then the payload bits of words 5 to 8
  function automatic logic [15:0] link_crc(frame_t frame);
    logic [559:0] stream;
    logic [ 15:0] crc;
    stream = {
      frame[0],
      frame[1],
      frame[2],
      frame[3],
      frame[4],
      frame[5][59:0],
      frame[6][59:0],
      frame[7][59:0],
      frame[8][59:0]
    };
    crc = CRC_INIT;
    for (int i = 69; i >= 0; i--) crc = crc_byte(crc, stream[8*i+:8]);
    return crc;
  endfunction

  function automatic logic [15:0] out_crc(logic [8*WORD_W-1:0] stream);
    logic [15:0] crc;
    crc = CRC_INIT;
    for (int i = WORD_W - 1; i >= 0; i--) crc = crc_byte(crc, stream[8*i+:8]);
    return crc;
  endfunction

  // A CRC [11:8] outside the marker nibbles keeps the marker out of every
  // window of three overhead nibbles that ends in word 6, 7 or 8
  function automatic bit crc_marker_safe(frame_t frame);
    logic [NIBBLE_W-1:0] nibble;
    nibble = frame[6][WORD_W-1:NIBBLE_LSB];
    return nibble != LINK_MARKER[11:8] && nibble != LINK_MARKER[7:4] &&
        nibble != LINK_MARKER[3:0];
  endfunction

  function automatic string hex64(logic [63:0] value);
    return $sformatf("%016x", value);
  endfunction

  // --------------------------------------------------------------------------
  // Models and checkers
  // --------------------------------------------------------------------------
  `include "tb_reg_model.svh"
  `include "tb_timing.svh"
  `include "tb_link_phy.svh"
  `include "tb_gt_sink.svh"
  `include "tb_lane_receiver.svh"
  `include "tb_ro_sink.svh"
  `include "tb_apb_master.svh"

endpackage

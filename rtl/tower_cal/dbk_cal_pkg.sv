// ============================================================================
// dbk_cal_pkg.sv : calibration word and tower map types
// ============================================================================

package dbk_cal_pkg;

  import dbk_pkg::*;

  // --------------------------------------------------------------------------
  // Calibration word, laid out as in the register
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int CAL_PEDESTAL_W = 10;
  localparam int CAL_GAIN_W     = 8;
  localparam int CAL_NOISE_W    = 10;
  localparam int CAL_GAIN_FRAC  = 6;
  localparam int NUM_LAYERS     = 2;
  localparam int LAYER_EM       = 0;
  localparam int LAYER_HAD      = 1;
  // verilog_format: on

  typedef struct packed {
    logic                      mask;
    logic [CAL_NOISE_W-1:0]    noise;
    logic [CAL_GAIN_W-1:0]     gain;
    logic [CAL_PEDESTAL_W-1:0] pedestal;
  } cal_word_t;

  localparam int CAL_WORD_W = $bits(cal_word_t);

  // Mask, noise, gain and pedestal, as a concatenation that Icarus also reads
  localparam cal_word_t CAL_WORD_RESET = {
    1'b0, CAL_NOISE_W'(0), CAL_GAIN_W'(dbk_reg_pkg::GAIN_RESET), CAL_PEDESTAL_W'(0)
  };

  typedef cal_word_t [NUM_LAYERS-1:0] cal_pair_t;
  typedef cal_pair_t [NUM_TOWERS-1:0] cal_table_t;

  // --------------------------------------------------------------------------
  // Register decode of the calibration range
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int CAL_LAYER_BIT = 2;
  localparam int CAL_TOWER_LSB = 3;
  localparam int CAL_TOWER_W   = 10;
  // verilog_format: on

  typedef logic [CAL_TOWER_W-1:0] cal_tower_t;

endpackage

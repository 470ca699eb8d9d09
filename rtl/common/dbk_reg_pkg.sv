// ============================================================================
// dbk_reg_pkg.sv : register map addresses, fields and reset values
// ============================================================================

package dbk_reg_pkg;

  localparam int ADDR_W = 20;
  typedef logic [ADDR_W-1:0] addr_t;

  // --------------------------------------------------------------------------
  // Regions
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam addr_t CTRL_BASE      = 20'h00000;
  localparam addr_t CTRL_END       = 20'h000FF;
  localparam addr_t RO_BASE        = 20'h00100;
  localparam addr_t RO_END         = 20'h001FF;
  localparam addr_t SPY_BASE       = 20'h00200;
  localparam addr_t SPY_END        = 20'h002FF;
  localparam addr_t LANE_BASE      = 20'h00800;
  localparam addr_t LANE_END       = 20'h00FFF;
  localparam addr_t LANE_STRIDE    = 20'h00020;
  localparam addr_t PHYS_BASE      = 20'h01000;
  localparam addr_t PHYS_END       = 20'h01FFF;
  localparam addr_t CAL_BASE       = 20'h02000;
  localparam addr_t CAL_END        = 20'h03FFF;
  localparam addr_t TRIG_BASE      = 20'h04000;
  localparam addr_t TRIG_END       = 20'h040FF;
  localparam addr_t IN_SPY_BASE    = 20'h40000;
  localparam addr_t IN_SPY_END     = 20'h5FFFF;
  localparam addr_t IN_SPY_STRIDE  = 20'h00200;
  localparam addr_t OUT_SPY_BASE   = 20'h60000;
  localparam addr_t OUT_SPY_END    = 20'h63FFF;
  localparam addr_t OUT_SPY_STRIDE = 20'h00020;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Physics scalar groups, one per unit
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam addr_t CTRL_PHYS_BASE  = 20'h01000;
  localparam addr_t CTRL_PHYS_END   = 20'h0103F;
  localparam addr_t LINK_PHYS_BASE  = 20'h01040;
  localparam addr_t LINK_PHYS_END   = 20'h0107F;
  localparam addr_t EG_PHYS_BASE    = 20'h01080;
  localparam addr_t EG_PHYS_END     = 20'h010BF;
  localparam addr_t JET_PHYS_BASE   = 20'h010C0;
  localparam addr_t JET_PHYS_END    = 20'h010FF;
  localparam addr_t PU_PHYS_BASE    = 20'h01100;
  localparam addr_t PU_PHYS_END     = 20'h0113F;
  localparam addr_t ESUMS_PHYS_BASE = 20'h01140;
  localparam addr_t ESUMS_PHYS_END  = 20'h0117F;
  localparam addr_t RO_PHYS_BASE    = 20'h01180;
  localparam addr_t RO_PHYS_END     = 20'h011BF;
  localparam addr_t TAU_PHYS_BASE   = 20'h011C0;
  localparam addr_t TAU_PHYS_END    = 20'h011FF;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Control and status (dbk_ctrl)
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam addr_t ID_ADDR             = 20'h00000;
  localparam addr_t CONTROL_ADDR        = 20'h00004;
  localparam addr_t STATUS_ADDR         = 20'h00008;
  localparam addr_t ORBIT_LENGTH_ADDR   = 20'h0000C;
  localparam addr_t STROBE_CONFIRM_ADDR = 20'h00010;
  localparam addr_t BCN_ADDR            = 20'h00014;
  localparam addr_t ORBIT_COUNT_ADDR    = 20'h00018;
  localparam addr_t EVENT_COUNT_ADDR    = 20'h0001C;
  localparam addr_t STROBE_ERRORS_ADDR  = 20'h00020;
  localparam addr_t ORBIT_ERRORS_ADDR   = 20'h00024;

  localparam logic [31:0] ID_VALUE = 32'hDB4C_0100;

  localparam int CONTROL_START_BIT = 0;
  localparam int CONTROL_STOP_BIT  = 1;
  localparam int CONTROL_CLEAR_BIT = 2;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Readout status (dbk_readout)
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam addr_t RO_STATUS_ADDR   = 20'h00100;
  localparam addr_t RO_LOST_ADDR     = 20'h00104;
  localparam addr_t RO_EVENTS_ADDR   = 20'h00108;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Spy control (dbk_spy)
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam addr_t SPY_CONTROL_ADDR    = 20'h00200;
  localparam addr_t PLAYBACK_ADDR       = 20'h00204;
  localparam addr_t IN_SPY_CONFIG_ADDR  = 20'h00208;
  localparam addr_t OUT_SPY_CONFIG_ADDR = 20'h0020C;
  localparam addr_t SPY_STATUS_ADDR     = 20'h00210;

  localparam int SPY_IN_ARM_BIT      = 0;
  localparam int SPY_IN_TRIGGER_BIT  = 1;
  localparam int SPY_OUT_ARM_BIT     = 2;
  localparam int SPY_OUT_TRIGGER_BIT = 3;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Lane status, per lane at LANE_BASE + LANE_STRIDE * lane (dbk_link_rx)
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam addr_t LANE_STATUS_OFS   = 20'h00;
  localparam addr_t LANE_CRC_OFS      = 20'h04;
  localparam addr_t LANE_MARKER_OFS   = 20'h08;
  localparam addr_t LANE_BCN_OFS      = 20'h0C;
  localparam addr_t LANE_ALIGN_OFS    = 20'h10;
  localparam addr_t LANE_UNLOCKED_OFS = 20'h14;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Physics scalars, double-buffered
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam addr_t BCN_OFFSET_ADDR         = 20'h01000;
  localparam addr_t ALIGN_LATENCY_ADDR      = 20'h01040;
  localparam addr_t LANE_ENABLE0_ADDR       = 20'h01044;
  localparam addr_t LANE_ENABLE1_ADDR       = 20'h01048;
  localparam addr_t LOCK_GOOD_ADDR          = 20'h0104C;
  localparam addr_t LOCK_BAD_ADDR           = 20'h01050;
  localparam addr_t BCN_ERR_LIMIT_ADDR      = 20'h01054;
  localparam addr_t EG_SEED_THRESHOLD_ADDR  = 20'h01080;
  localparam addr_t EG_HAD_FRACTION_ADDR    = 20'h01084;
  localparam addr_t EG_ISO_FRACTION_ADDR    = 20'h01088;
  localparam addr_t JET_SEED_THRESHOLD_ADDR = 20'h010C0;
  localparam addr_t PU_THRESHOLD_ADDR       = 20'h01100;
  localparam addr_t HT_THRESHOLD_ADDR       = 20'h01140;
  localparam addr_t L1_LATENCY_ADDR         = 20'h01180;
  localparam addr_t READOUT_WINDOW_ADDR     = 20'h01184;
  localparam addr_t TAU_SEED_THRESHOLD_ADDR = 20'h011C0;
  localparam addr_t TAU_ISO_FRACTION_ADDR   = 20'h011C4;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Reset values
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int ORBIT_LENGTH_RESET       = 3564;
  localparam int STROBE_CONFIRM_RESET     = 3;
  localparam int ALIGN_LATENCY_RESET      = 30;
  localparam int LOCK_GOOD_RESET          = 3;
  localparam int LOCK_BAD_RESET           = 3;
  localparam int BCN_ERR_LIMIT_RESET      = 3;
  localparam int EG_SEED_THRESHOLD_RESET  = 8;
  localparam int EG_HAD_FRACTION_RESET    = 32;
  localparam int EG_ISO_FRACTION_RESET    = 32;
  localparam int JET_SEED_THRESHOLD_RESET = 16;
  localparam int PU_THRESHOLD_RESET       = 8;
  localparam int HT_THRESHOLD_RESET       = 30;
  localparam int L1_LATENCY_RESET         = 100;
  localparam int TAU_SEED_THRESHOLD_RESET = 8;
  localparam int TAU_ISO_FRACTION_RESET   = 32;
  localparam int GAIN_RESET               = 64;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Calibration word fields
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int CAL_PEDESTAL_LSB = 0;
  localparam int CAL_GAIN_LSB     = 10;
  localparam int CAL_NOISE_LSB    = 18;
  localparam int CAL_MASK_BIT     = 28;
  // verilog_format: on

endpackage

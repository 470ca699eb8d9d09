// ============================================================================
// tb_reg_model.svh : register map, PSLVERR rules and read-back values
// ============================================================================

typedef enum int {
  REG_NONE,
  REG_RO,
  REG_WO,
  REG_RW
} reg_access_e;

typedef struct {
  reg_access_e access;
  bit                  physics;
  logic [31:0]         mask;
  bit                  has_range;
  longint              low;
  longint              high;
  bit                  signed12;
  bit                  known_reset;
  logic [31:0]         reset;
} reg_info_t;

class tb_reg_model;

  logic [31:0] shadow[logic   [REG_ADDR_W-1:0]];

  bit          spy_in_armed;
  bit          spy_out_armed;
  bit          playback;

  function logic [31:0] lane_enable_mask(int bank);
    int lanes;
    lanes = NUM_LANES - 32 * bank;
    if (lanes <= 0) return '0;
    if (lanes >= 32) return '1;
    return (32'd1 << lanes) - 1;
  endfunction

  function reg_info_t make(reg_access_e access, bit physics, logic [31:0] mask, longint low,
                           longint high, logic [31:0] reset);
    reg_info_t info;
    info.access      = access;
    info.physics     = physics;
    info.mask        = mask;
    info.has_range   = (high >= 0);
    info.low         = low;
    info.high        = high;
    info.signed12    = 0;
    info.known_reset = 1;
    info.reset       = reset;
    return info;
  endfunction

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  function reg_info_t info(logic [REG_ADDR_W-1:0] byte_addr);
    logic      [REG_ADDR_W-1:0] addr;
    reg_info_t                  result;
    int                         offset;
    addr   = {byte_addr[REG_ADDR_W-1:2], 2'b00};
    result = make(REG_NONE, 0, '0, 0, -1, '0);

    case (addr)
      ID_ADDR: result = make(REG_RO, 0, '1, 0, -1, ID_VALUE);
      CONTROL_ADDR: result = make(REG_WO, 0, 32'h7, 0, -1, '0);
      STATUS_ADDR: result = make(REG_RO, 0, 32'h1F, 0, -1, '0);
      ORBIT_LENGTH_ADDR:
      result = make(REG_RW, 0, 32'hFFF, ORBIT_LENGTH_MIN, 4095, ORBIT_LENGTH_RESET);
      STROBE_CONFIRM_ADDR: result = make(REG_RW, 0, 32'hF, 1, 15, STROBE_CONFIRM_RESET);
      BCN_ADDR: result = make(REG_RO, 0, 32'hFFF, 0, -1, '0);
      ORBIT_COUNT_ADDR: result = make(REG_RO, 0, '1, 0, -1, '0);
      EVENT_COUNT_ADDR: result = make(REG_RO, 0, '1, 0, -1, '0);
      STROBE_ERRORS_ADDR: result = make(REG_RO, 0, 32'hFFFF, 0, -1, '0);
      ORBIT_ERRORS_ADDR: result = make(REG_RO, 0, 32'hFFFF, 0, -1, '0);
      RO_STATUS_ADDR: result = make(REG_RO, 0, 32'h3F, 0, -1, DERAND_SLOTS);
      RO_LOST_ADDR: result = make(REG_RO, 0, '1, 0, -1, '0);
      RO_EVENTS_ADDR: result = make(REG_RO, 0, '1, 0, -1, '0);
      SPY_CONTROL_ADDR: result = make(REG_WO, 0, 32'hF, 0, -1, '0);
      PLAYBACK_ADDR: result = make(REG_RW, 0, 32'h1, 0, -1, '0);
      IN_SPY_CONFIG_ADDR: result = make(REG_RW, 0, 32'h0FFF_00F7, 0, -1, '0);
      OUT_SPY_CONFIG_ADDR: result = make(REG_RW, 0, 32'h0FFF_01F7, 0, -1, '0);
      SPY_STATUS_ADDR: result = make(REG_RO, 0, 32'h1F0F_030B, 0, -1, '0);

      BCN_OFFSET_ADDR: result = make(REG_RW, 1, 32'hFFF, 0, 15, '0);
      ALIGN_LATENCY_ADDR:
      result = make(REG_RW, 1, 32'h3F, ALIGN_LATENCY_MIN, ALIGN_LATENCY_MAX, ALIGN_LATENCY_RESET);
      LANE_ENABLE0_ADDR: result = make(REG_RW, 1, lane_enable_mask(0), 0, -1, lane_enable_mask(0));
      LANE_ENABLE1_ADDR: result = make(REG_RW, 1, lane_enable_mask(1), 0, -1, lane_enable_mask(1));
      LOCK_GOOD_ADDR: result = make(REG_RW, 1, 32'hF, 1, 15, LOCK_GOOD_RESET);
      LOCK_BAD_ADDR: result = make(REG_RW, 1, 32'hF, 1, 15, LOCK_BAD_RESET);
      BCN_ERR_LIMIT_ADDR: result = make(REG_RW, 1, 32'hF, 1, 15, BCN_ERR_LIMIT_RESET);
      EG_SEED_THRESHOLD_ADDR: result = make(REG_RW, 1, 32'h3FF, 0, -1, EG_SEED_THRESHOLD_RESET);
      EG_HAD_FRACTION_ADDR: result = make(REG_RW, 1, 32'hFF, 0, -1, EG_HAD_FRACTION_RESET);
      EG_ISO_FRACTION_ADDR: result = make(REG_RW, 1, 32'hFF, 0, -1, EG_ISO_FRACTION_RESET);
      JET_SEED_THRESHOLD_ADDR: result = make(REG_RW, 1, 32'h7FFF, 0, -1, JET_SEED_THRESHOLD_RESET);
      PU_THRESHOLD_ADDR: result = make(REG_RW, 1, 32'h7FF, 0, -1, PU_THRESHOLD_RESET);
      HT_THRESHOLD_ADDR: result = make(REG_RW, 1, 32'h3FFFF, 0, -1, HT_THRESHOLD_RESET);
      L1_LATENCY_ADDR:
      result = make(REG_RW, 1, 32'h1FF, L1_LATENCY_MIN, L1_LATENCY_MAX, L1_LATENCY_RESET);
      READOUT_WINDOW_ADDR: result = make(REG_RW, 1, 32'hF, 0, -1, '0);
      TAU_SEED_THRESHOLD_ADDR: result = make(REG_RW, 1, 32'h7FF, 0, -1, TAU_SEED_THRESHOLD_RESET);
      TAU_ISO_FRACTION_ADDR: result = make(REG_RW, 1, 32'hFF, 0, -1, TAU_ISO_FRACTION_RESET);
      default: ;
    endcase

    // Lane counters
    if (addr >= LANE_BASE && addr < LANE_BASE + LANE_STRIDE * NUM_LANES) begin
      offset = int'(addr - LANE_BASE) % int'(LANE_STRIDE);
      if (offset <= int'(LANE_UNLOCKED_OFS)) begin
        result = make(REG_RO, 0, (offset == 0) ? 32'h3 : 32'hFFFF, 0, -1, '0);
        result.known_reset = 0;
      end
    end

    // Calibration words
    if (addr >= CAL_BASE && addr < CAL_BASE + 8 * NUM_TOWERS) begin
      result = make(REG_RW, 1, 32'h1FFF_FFFF, 0, -1, 32'(GAIN_RESET) << CAL_GAIN_LSB);
    end

    // COS and SIN
    if (addr >= TRIG_BASE && addr < TRIG_BASE + 8 * CORE_PHI) begin
      result          = make(REG_RW, 1, 32'hFFF, 0, -1, '0);
      result.signed12 = 1;
    end

    // Spy windows hold RAM contents without reset
    if (addr >= IN_SPY_BASE && addr <= IN_SPY_END) begin
      offset = int'(addr - IN_SPY_BASE);
      if (offset / int'(IN_SPY_STRIDE) < 16 * WORDS_PER_FRAME &&
          (offset % int'(IN_SPY_STRIDE)) / 4 < 2 * NUM_LANES) begin
        result             = make(REG_RW, 0, '1, 0, -1, '0);
        result.known_reset = 0;
      end
    end
    if (addr >= OUT_SPY_BASE && addr <= OUT_SPY_END) begin
      offset = int'(addr - OUT_SPY_BASE);
      if (offset / int'(OUT_SPY_STRIDE) < 32 * WORDS_PER_FRAME) begin
        result             = make(REG_RW, 0, '1, 0, -1, '0);
        result.known_reset = 0;
      end
    end
    return result;
  endfunction

  function logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function logic [31:0] current(logic [REG_ADDR_W-1:0] byte_addr);
    logic      [REG_ADDR_W-1:0] addr;
    reg_info_t                  reg_info;
    addr     = {byte_addr[REG_ADDR_W-1:2], 2'b00};
    reg_info = info(addr);
    if (shadow.exists(addr)) return shadow[addr];
    return reg_info.reset & reg_info.mask;
  endfunction

  function logic [31:0] merged(logic [REG_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    mask = strobe_mask(strb);
    return ((current(addr) & ~mask) | (data & mask)) & info(addr).mask;
  endfunction

  // --------------------------------------------------------------------------
  // PSLVERR rules
  // --------------------------------------------------------------------------
  function bit expect_error(bit write, logic [REG_ADDR_W-1:0] addr, logic [31:0] data,
                            logic [3:0] strb, run_state_e state, bit core_reset);
    reg_info_t reg_info;
    logic [31:0] value;
    logic [REG_ADDR_W-1:0] word_addr;
    word_addr = {addr[REG_ADDR_W-1:2], 2'b00};
    reg_info  = info(addr);

    if (core_reset) return 1;
    if (reg_info.access == REG_NONE) return 1;
    if (!write) begin
      if (word_addr >= IN_SPY_BASE && word_addr <= IN_SPY_END && (spy_in_armed || playback))
        return 1;
      if (word_addr >= OUT_SPY_BASE && word_addr <= OUT_SPY_END && spy_out_armed) return 1;
      return 0;
    end
    if (reg_info.access == REG_RO) return 1;
    if (reg_info.physics && state != RUN_IDLE) return 1;
    if ((word_addr == ORBIT_LENGTH_ADDR || word_addr == STROBE_CONFIRM_ADDR) && state != RUN_IDLE)
      return 1;
    if (word_addr >= IN_SPY_BASE && word_addr <= IN_SPY_END && (spy_in_armed || playback)) return 1;
    if (word_addr >= OUT_SPY_BASE && word_addr <= OUT_SPY_END && spy_out_armed) return 1;

    if (reg_info.access == REG_WO) value = data & strobe_mask(strb) & reg_info.mask;
    else value = merged(addr, data, strb);
    if (reg_info.has_range && (value < reg_info.low || value > reg_info.high)) return 1;
    if (word_addr == READOUT_WINDOW_ADDR && value[1:0] + value[3:2] > MAX_WINDOW - 1) return 1;
    if (word_addr == CONTROL_ADDR) begin
      if (value[CONTROL_START_BIT] && state != RUN_IDLE) return 1;
      if (value[CONTROL_STOP_BIT] && state != RUN_RUNNING) return 1;
    end
    if (word_addr == SPY_CONTROL_ADDR && value[SPY_IN_ARM_BIT] && playback) return 1;
    if (word_addr == PLAYBACK_ADDR && value[0] && spy_in_armed) return 1;
    return 0;
  endfunction

  function void commit(logic [REG_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb);
    if (info(addr).access == REG_RW)
      shadow[{addr[REG_ADDR_W-1:2], 2'b00}] = merged(addr, data, strb);
  endfunction

  // Read-back value, when the model knows it
  function bit expected_read(logic [REG_ADDR_W-1:0] addr, output logic [31:0] value);
    reg_info_t reg_info;
    reg_info = info(addr);
    value    = '0;
    if (reg_info.access == REG_NONE || reg_info.access == REG_WO) return 0;
    if (reg_info.access == REG_RO) begin
      value = reg_info.reset;
      return ({addr[REG_ADDR_W-1:2], 2'b00} == ID_ADDR);
    end
    if (!reg_info.known_reset && !shadow.exists({addr[REG_ADDR_W-1:2], 2'b00})) return 0;
    value = current(addr);
    if (reg_info.signed12) value = {{20{value[11]}}, value[11:0]};
    return 1;
  endfunction

  function void reset_core();
    shadow.delete();
    spy_in_armed  = 0;
    spy_out_armed = 0;
    playback      = 0;
  endfunction

  // Physics values that the testbench itself needs
  function phys_t physics();
    phys_t phys;
    logic [63:0] enable;
    phys.bcn_offset    = current(BCN_OFFSET_ADDR) [BCN_W-1:0];
    phys.align_latency = current(ALIGN_LATENCY_ADDR) [5:0];
    phys.l1_latency    = current(L1_LATENCY_ADDR) [SEQ_W-1:0];
    phys.pre           = current(READOUT_WINDOW_ADDR) [1:0];
    phys.post          = current(READOUT_WINDOW_ADDR) [3:2];
    enable             = {current(LANE_ENABLE1_ADDR), current(LANE_ENABLE0_ADDR)};
    phys.lane_enable   = enable[NUM_LANES-1:0];
    return phys;
  endfunction

endclass

// ============================================================================
// tb_scenarios.svh : test scenarios selected by +test
// ============================================================================

// ----------------------------------------------------------------------------
// Waiting
// ----------------------------------------------------------------------------
task automatic wait_cycles(int count);
  repeat (count) @(posedge clk_i);
endtask

task automatic wait_crossings(int count);
  wait_cycles(count * CROSSING_CYCLES);
endtask

task automatic wait_boundary(int limit_crossings = 5000);
  longint start;
  int     waited;
  start  = timing.boundaries;
  waited = 0;
  while (timing.boundaries == start) begin
    @(posedge clk_i);
    waited++;
    if (waited > limit_crossings * CROSSING_CYCLES) begin
      fail("no orbit boundary within the wait limit");
      return;
    end
  end
endtask

// ----------------------------------------------------------------------------
// Register access with the expected PSLVERR
// ----------------------------------------------------------------------------
task automatic reg_access(bit write, logic [REG_ADDR_W-1:0] addr, logic [31:0] wdata,
                          logic [3:0] strb, output logic [31:0] rdata, output bit err,
                          input bit either = 0);
  string        kind;
  bit           expect_err;
  bit           done;
  bit           known;
  logic  [31:0] expected;
  kind       = apb.access_name(write);
  expect_err = regs.expect_error(write, addr, wdata, strb, timing.state, core_in_reset);
  known      = !write && regs.expected_read(addr, expected);
  apb.access(write, addr, wdata, strb, rdata, err, done);
  if (!done) begin
    fail($sformatf("APB %s %05x did not complete", kind, addr));
    return;
  end
  if (either) begin
    note($sformatf("APB %s %05x across a reset returned PSLVERR %0d", kind, addr, err));
    return;
  end
  if (err != expect_err) begin
    fail($sformatf(
         "APB %s %05x data %08x strobes %01x: PSLVERR %0d, expected %0d",
         kind,
         addr,
         wdata,
         strb,
         err,
         expect_err
         ));
  end
  if (err) return;
  if (write) begin
    regs.commit(addr, wdata, strb);
    if ({addr[REG_ADDR_W-1:2], 2'b00} == CONTROL_ADDR && strb[0]) begin
      if (wdata[CONTROL_START_BIT]) timing.start_command();
      if (wdata[CONTROL_STOP_BIT]) timing.stop_command();
    end
    if ({addr[REG_ADDR_W-1:2], 2'b00} == SPY_CONTROL_ADDR && strb[0]) begin
      if (wdata[SPY_IN_ARM_BIT]) regs.spy_in_armed = 1;
      if (wdata[SPY_OUT_ARM_BIT]) regs.spy_out_armed = 1;
    end
    if ({addr[REG_ADDR_W-1:2], 2'b00} == PLAYBACK_ADDR && strb[0]) regs.playback = wdata[0];
    if ({addr[REG_ADDR_W-1:2], 2'b00} == ORBIT_LENGTH_ADDR) begin
      timing.orbit_length = int'(regs.current(ORBIT_LENGTH_ADDR));
    end
  end else if (known && rdata !== expected) begin
    fail($sformatf("APB read %05x returned %08x, expected %08x", addr, rdata, expected));
  end
endtask

task automatic reg_write(logic [REG_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  logic [31:0] rdata;
  bit          err;
  reg_access(1, addr, data, strb, rdata, err);
endtask

task automatic reg_read(logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
  bit err;
  reg_access(0, addr, '0, 4'h0, data, err);
endtask

task automatic reg_expect(logic [REG_ADDR_W-1:0] addr, logic [31:0] expected,
                          logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    fail($sformatf(
         "register %05x reads %08x, expected %08x under mask %08x", addr, data, expected, mask));
  end
endtask

function automatic logic [REG_ADDR_W-1:0] lane_reg(int lane, logic [REG_ADDR_W-1:0] offset);
  return LANE_BASE + LANE_STRIDE * REG_ADDR_W'(lane) + offset;
endfunction

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
// COS and SIN table as written by write_trig, one entry per core column
int esums_cos[CORE_PHI];
int esums_sin[CORE_PHI];

task automatic write_trig(bit random_values);
  real angle;
  int  cos_value;
  int  sin_value;
  for (int column = 0; column < CORE_PHI; column++) begin
    if (random_values) begin
      cos_value = $urandom_range(4095, 0) - 2048;
      sin_value = $urandom_range(4095, 0) - 2048;
    end else begin
      angle     = 2.0 * 3.14159265358979 * (column + 0.5) / CORE_PHI;
      cos_value = $rtoi($floor(2047.0 * $cos(angle) + 0.5));
      sin_value = $rtoi($floor(2047.0 * $sin(angle) + 0.5));
    end
    esums_cos[column] = cos_value;
    esums_sin[column] = sin_value;
    reg_write(TRIG_BASE + REG_ADDR_W'(8 * column), 32'(cos_value));
    reg_write(TRIG_BASE + REG_ADDR_W'(8 * column + 4), 32'(sin_value));
  end
endtask

task automatic write_calibration(int count);
  int          tower;
  int          layer;
  logic [31:0] word;
  for (int i = 0; i < count; i++) begin
    tower = $urandom_range(NUM_TOWERS - 1, 0);
    layer = $urandom_range(1, 0);
    word  = 32'($urandom_range(7, 0)) << CAL_PEDESTAL_LSB;
    word |= 32'($urandom_range(100, 40)) << CAL_GAIN_LSB;
    word |= 32'($urandom_range(3, 0)) << CAL_NOISE_LSB;
    word |= 32'($urandom_range(15, 0) == 0) << CAL_MASK_BIT;
    reg_write(CAL_BASE + REG_ADDR_W'(8 * tower + 4 * layer), word);
  end
endtask

task automatic write_thresholds();
  reg_write(EG_SEED_THRESHOLD_ADDR, $urandom_range(16, 4));
  reg_write(EG_HAD_FRACTION_ADDR, $urandom_range(64, 16));
  reg_write(EG_ISO_FRACTION_ADDR, $urandom_range(64, 16));
  reg_write(JET_SEED_THRESHOLD_ADDR, $urandom_range(40, 8));
  reg_write(PU_THRESHOLD_ADDR, $urandom_range(24, 4));
  reg_write(HT_THRESHOLD_ADDR, $urandom_range(60, 10));

  // One draw in four takes a tau seed threshold from 41 to 600, which the
  // plateaus and the random towers of EM 100 to 900 still reach
  if ($urandom_range(3, 0) == 0) reg_write(TAU_SEED_THRESHOLD_ADDR, $urandom_range(600, 41));
  else reg_write(TAU_SEED_THRESHOLD_ADDR, $urandom_range(40, 0));
  reg_write(TAU_ISO_FRACTION_ADDR, $urandom_range(255, 0));
endtask

// ----------------------------------------------------------------------------
// Power-up and run start
// ----------------------------------------------------------------------------
task automatic release_resets();
  wait_cycles(6);
  @(negedge clk_i);
  core_reset_request = 0;
  @(posedge clk_i);
  core_in_reset = 0;
  apb.reset_release();
  wait_cycles(4);
endtask

task automatic start_crossings(int orbit_length);
  reg_write(ORBIT_LENGTH_ADDR, orbit_length);
  timing.restart();
  @(negedge clk_i);
  timing.enabled = 1;
  wait_crossings(4);
  timing.marker_request = 1;
  wait_boundary();
  note("first orbit marker sent");
endtask

// START just after a boundary, then wait for RUNNING
task automatic start_run();
  wait_crossings(2);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT);
  wait_boundary();
  wait_boundary();
  wait_crossings(2);
  if (timing.state != RUN_RUNNING) fail("testbench run state is not RUNNING after two boundaries");
  reg_expect(STATUS_ADDR, 32'(RUN_RUNNING), 32'h3);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
  events_at_clear = ro.events;
  gt.arm();
endtask

task automatic stop_run();
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);
  wait_boundary();
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
endtask

task automatic check_lanes_locked(int skip_lane = -1);
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (lane != skip_lane) reg_expect(lane_reg(lane, LANE_STATUS_OFS), 32'd2);
  end
endtask

task automatic check_lane_clean(int lane);
  for (int offset = int'(LANE_CRC_OFS); offset <= int'(LANE_UNLOCKED_OFS); offset += 4) begin
    reg_expect(lane_reg(lane, REG_ADDR_W'(offset)), 32'd0);
  end
endtask

task automatic check_lane_counters_zero();
  for (int lane = 0; lane < NUM_LANES; lane++) check_lane_clean(lane);
endtask

// Lane status counter within low to high. COUNTER_MAX as the upper bound
// leaves the counter bounded from below only.
localparam longint COUNTER_MAX = 64'hFFFF_FFFF;

task automatic check_lane_counter(int lane, logic [REG_ADDR_W-1:0] offset, longint low,
                                  longint high);
  logic  [31:0] data;
  string        range;
  reg_read(lane_reg(lane, offset), data);
  if (longint'(data) < low || longint'(data) > high) begin
    if (high == COUNTER_MAX) range = $sformatf("at least %0d", low);
    else range = $sformatf("%0d to %0d", low, high);
    fail($sformatf("lane %0d counter %02x is %0d, expected %s", lane, offset, data, range));
  end
endtask

task automatic drain_readout(int limit_crossings = 400);
  int waited;
  waited = 0;
  while (timing.expected.size() > 0 && waited < limit_crossings) begin
    wait_crossings(1);
    waited++;
  end
  if (timing.expected.size() > 0) begin
    fail($sformatf("%0d accepts never read out", timing.expected.size()));
  end
endtask

// RO_LOST and RO_EVENTS count from the CLEAR_COUNTERS write of start_run
task automatic check_readout_counters(longint lost);
  reg_expect(RO_LOST_ADDR, 32'(lost));
  reg_expect(RO_EVENTS_ADDR, 32'(ro.events - events_at_clear));
  reg_expect(EVENT_COUNT_ADDR, 32'(timing.event_count));
endtask

// ----------------------------------------------------------------------------
// Register map checks in IDLE
// ----------------------------------------------------------------------------
task automatic register_checks();
  logic [31:0] data;
  reg_expect(ID_ADDR, ID_VALUE);
  reg_read(STATUS_ADDR, data);
  reg_read(20'h00028, data);
  reg_read(20'h01058, data);
  reg_read(lane_reg(0, 20'h18), data);
  reg_read(lane_reg(NUM_LANES, LANE_STATUS_OFS), data);
  reg_read(CAL_BASE + REG_ADDR_W'(8 * NUM_TOWERS), data);
  reg_read(TRIG_BASE + REG_ADDR_W'(8 * CORE_PHI), data);
  reg_read(OUT_SPY_BASE + OUT_SPY_STRIDE * 288, data);
  reg_write(STATUS_ADDR, 32'h1);
  reg_write(BCN_ADDR, 32'h5);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);
  reg_write(ORBIT_LENGTH_ADDR, 32'd10);
  reg_write(ORBIT_LENGTH_ADDR, 32'h1000);
  reg_write(STROBE_CONFIRM_ADDR, 32'd0);
  reg_write(BCN_OFFSET_ADDR, 32'd16);
  reg_write(ALIGN_LATENCY_ADDR, 32'd27);
  reg_write(ALIGN_LATENCY_ADDR, 32'd35);
  reg_write(L1_LATENCY_ADDR, 32'd15);
  reg_write(L1_LATENCY_ADDR, 32'd501);
  reg_write(READOUT_WINDOW_ADDR, 32'h6);
  reg_write(LOCK_GOOD_ADDR, 32'd0);
  reg_write(EG_ISO_FRACTION_ADDR, 32'hFFFF_FF55, 4'b0001);
  reg_read(EG_ISO_FRACTION_ADDR, data);
  reg_write(HT_THRESHOLD_ADDR, 32'h0003_0000, 4'b0100);
  reg_read(HT_THRESHOLD_ADDR, data);
  reg_write(HT_THRESHOLD_ADDR, 32'd30);
  reg_write(ORBIT_LENGTH_ADDR, 32'h0000_0100, 4'b0001);
  reg_read(ORBIT_LENGTH_ADDR, data);
  reg_write(LANE_ENABLE1_ADDR, 32'hFFFF_FFFF);
  reg_read(LANE_ENABLE1_ADDR, data);
  reg_read(LANE_ENABLE0_ADDR, data);
  reg_write(TRIG_BASE, 32'h0000_0800);
  reg_read(TRIG_BASE, data);
  reg_read(CAL_BASE + 20'h4, data);

  // Spy windows and the input spy against playback
  reg_write(OUT_SPY_BASE + 20'h4, 32'h1234_5678);
  reg_read(OUT_SPY_BASE + 20'h4, data);
  reg_write(IN_SPY_CONFIG_ADDR, 32'h0);
  reg_write(SPY_CONTROL_ADDR, 32'(1) << SPY_IN_ARM_BIT);
  reg_write(PLAYBACK_ADDR, 32'h1);
  reg_read(IN_SPY_BASE, data);
  reg_write(IN_SPY_BASE, 32'h0);
  reg_read(OUT_SPY_BASE + 20'h4, data);
  reg_write(SPY_CONTROL_ADDR, 32'(1) << SPY_IN_TRIGGER_BIT);
endtask

// Accesses that RUNNING must refuse
task automatic running_checks();
  logic [31:0] data;
  reg_write(EG_SEED_THRESHOLD_ADDR, 32'd9);
  reg_write(CAL_BASE, 32'h0001_0000);
  reg_write(TRIG_BASE + 20'h4, 32'h0000_0100);
  reg_write(ORBIT_LENGTH_ADDR, 32'd128);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT);
  reg_read(L1_LATENCY_ADDR, data);
  reg_read(READOUT_WINDOW_ADDR, data);
endtask

// ----------------------------------------------------------------------------
// Scenarios
// ----------------------------------------------------------------------------
task automatic test_smoke();
  longint events_before;
  register_checks();
  write_thresholds();
  write_trig(0);
  write_calibration(48);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  reg_write(L1_LATENCY_ADDR, 32'd100);
  phy.random_skews();
  start_crossings(64);

  // An accept in IDLE must be ignored
  timing.accept_request = 1;
  start_run();
  running_checks();
  check_lanes_locked();
  ro.ready_percent          = 50;
  timing.accept_denominator = 20;
  timing.accepts_on         = 1;
  wait_crossings(300);
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);
  reg_expect(STROBE_ERRORS_ADDR, 32'd0);
  reg_expect(ORBIT_ERRORS_ADDR, 32'd0);
  stop_run();
  events_before         = ro.events;
  timing.accept_request = 1;
  wait_crossings(20);
  if (ro.events != events_before) fail("an accept outside RUNNING produced an event");
endtask

// ----------------------------------------------------------------------------
// Lanes for fault scenarios
// ----------------------------------------------------------------------------
// Core towers that a lane carries under the tower map
function automatic int lane_core_towers(int lane);
  int tower;
  int eta;
  int phi;
  int count;
  count = 0;
  for (int slot = 0; slot < TOWERS_PER_LANE; slot++) begin
    tower = TOWERS_PER_LANE * lane + slot;
    eta   = tower % ETA;
    phi   = tower / ETA;
    if (tower < NUM_TOWERS && eta >= HALO && eta < ETA - HALO && phi >= HALO && phi < PHI - HALO)
      count++;
  end
  return count;
endfunction

// Distinct lanes whose slots all carry towers, spread over those with core
// towers and then taken from the others in lane order. A short last lane is
// never picked, because make_marker_safe changes a tower of word 1.
function automatic void pick_fault_lanes(int count, output int lanes[$]);
  int core [$];
  int other[$];
  lanes.delete();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (TOWERS_PER_LANE * (lane + 1) > NUM_TOWERS) continue;
    if (lane_core_towers(lane) > 0) core.push_back(lane);
    else other.push_back(lane);
  end
  if (core.size() >= count) begin
    for (int k = 0; k < count; k++) lanes.push_back(core[(2*k+1)*core.size()/(2*count)]);
  end else begin
    lanes = core;
    for (int k = 0; k < other.size() && lanes.size() < count; k++) lanes.push_back(other[k]);
  end
  if (lanes.size() < count) begin
    fail($sformatf("%0d fault lanes needed, the build has %0d full lanes", count, lanes.size()));
  end
endfunction

task automatic disable_one_lane(int lane);
  logic [63:0] enable;
  enable = ~(64'd1 << lane);
  reg_write(LANE_ENABLE0_ADDR, enable[31:0]);
  reg_write(LANE_ENABLE1_ADDR, enable[63:32]);
endtask

task automatic test_lanes();
  int lanes[$];
  int crc_lane;
  int marker_lane;
  int bcn_lane;
  int relock_lane;
  int loss_lane;
  int slip_lane;
  int disabled_lane;

  pick_fault_lanes(7, lanes);
  if (lanes.size() < 7) return;
  crc_lane      = lanes[0];
  marker_lane   = lanes[1];
  bcn_lane      = lanes[2];
  relock_lane   = lanes[3];
  loss_lane     = lanes[4];
  slip_lane     = lanes[5];
  disabled_lane = lanes[6];
  note($sformatf(
       "CRC lane %0d, marker lane %0d, BCN lane %0d, relock lane %0d, loss lane %0d, slip lane %0d, lane %0d disabled",
       crc_lane,
       marker_lane,
       bcn_lane,
       relock_lane,
       loss_lane,
       slip_lane,
       disabled_lane
       ));

  phy.random_skews();
  phy.skew[0]           = 0;
  phy.skew[1]           = 16;
  phy.skew[2]           = 16;
  phy.skew[3]           = 0;
  phy.skew[relock_lane] = 16;
  if (phy.skew[slip_lane] > 12) phy.skew[slip_lane] = 12;
  reg_write(ALIGN_LATENCY_ADDR, 32'd32);
  disable_one_lane(disabled_lane);
  write_thresholds();
  write_trig(0);
  start_crossings(64);
  start_run();
  check_lanes_locked();

  // Single errors on a locked lane
  phy.crc_faults[crc_lane]       = 1;
  phy.marker_faults[marker_lane] = 1;
  phy.bcn_faults[bcn_lane]       = 1;
  wait_crossings(20);

  // Relock after LOCK_BAD bad frames, lane loss, slip
  phy.crc_faults[relock_lane] = 3;
  phy.loss_frames[loss_lane]  = 4;
  phy.slip_words[slip_lane]   = 3;
  wait_crossings(80);

  check_lanes_locked();
  reg_expect(lane_reg(crc_lane, LANE_CRC_OFS), 32'd1);
  reg_expect(lane_reg(crc_lane, LANE_MARKER_OFS), 32'd0);
  reg_expect(lane_reg(marker_lane, LANE_MARKER_OFS), 32'd1);
  reg_expect(lane_reg(marker_lane, LANE_CRC_OFS), 32'd0);
  check_lane_clean(disabled_lane);

  // Bad frames that complete before the read of an earlier crossing turn it unlocked, so only
  // the first CRC error of the relocking lane is certain even at skew 16.
  check_lane_counter(relock_lane, LANE_CRC_OFS, 1, COUNTER_MAX);
  check_lane_counter(relock_lane, LANE_UNLOCKED_OFS, 1, COUNTER_MAX);
  if (gt.fail_frames[relock_lane] < 3) begin
    fail($sformatf(
         "lane %0d failed in %0d frames, expected at least 3",
         relock_lane,
         gt.fail_frames[relock_lane]
         ));
  end
  check_lane_counter(loss_lane, LANE_BCN_OFS, 1, COUNTER_MAX);
  check_lane_counter(bcn_lane, LANE_BCN_OFS, 1, COUNTER_MAX);

  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (lane inside {crc_lane, marker_lane, bcn_lane, relock_lane, loss_lane, slip_lane,
                     disabled_lane}) begin
      if (gt.fail_frames[lane] == 0) fail($sformatf("lane %0d never flagged failed", lane));
    end else if (gt.fail_frames[lane] != 0) begin
      fail($sformatf("lane %0d flagged failed in %0d frames", lane, gt.fail_frames[lane]));
    end
  end
  if (gt.last_mask != (lane_mask_t'(1) << disabled_lane)) begin
    fail($sformatf("failed-lane mask %09x after recovery", gt.last_mask));
  end
  stop_run();
endtask

task automatic test_bcn_offset();
  reg_write(BCN_OFFSET_ADDR, 32'd3);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  write_trig(0);
  phy.random_skews();
  start_crossings(64);
  start_run();
  ro.ready_percent  = 50;
  timing.accepts_on = 1;
  wait_crossings(64 * 6);
  timing.accepts_on = 0;
  drain_readout();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (gt.fail_frames[lane] != 0)
      fail($sformatf("lane %0d failed in %0d frames", lane, gt.fail_frames[lane]));
  end
  check_lane_counters_zero();
  check_readout_counters(0);
  stop_run();
endtask

task automatic test_readout();
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  reg_write(L1_LATENCY_ADDR, L1_LATENCY_MIN);
  write_trig(0);
  phy.random_skews();
  start_crossings(200);
  start_run();
  ro.ready_percent          = 50;
  timing.accept_denominator = 40;
  timing.accept_window      = 128;
  timing.accept_limit       = 8;
  timing.accepts_on         = 1;
  wait_crossings(4200);
  timing.accepts_on = 0;
  drain_readout();
  if (ro.busy_cycles != 0) fail($sformatf("busy_o high for %0d cycles", ro.busy_cycles));
  if (ro.events != timing.accepts_sent)
    fail($sformatf("%0d events for %0d accepts", ro.events, timing.accepts_sent));
  note($sformatf(
       "readout: %0d accepts, %0d events, %0d words, busy %0d cycles",
       timing.accepts_sent,
       ro.events,
       ro.words_taken,
       ro.busy_cycles
       ));
  check_readout_counters(0);
  stop_run();
endtask

`include "tb_scen_soak.svh"

task automatic test_derand_full();
  int accepts;
  reg_write(READOUT_WINDOW_ADDR, 32'h8);
  reg_write(L1_LATENCY_ADDR, L1_LATENCY_MIN);
  phy.random_skews();
  start_crossings(64);
  start_run();
  ro.stall = 1;
  accepts  = DERAND_SLOTS + 4;
  for (int i = 0; i < accepts; i++) begin
    timing.accept_request = 1;
    wait_crossings(3);
    if (i < DERAND_SLOTS - BUSY_FREE_SLOTS && ro.busy_now)
      fail($sformatf("busy_o after %0d accepts", i + 1));
    if (i >= DERAND_SLOTS - BUSY_FREE_SLOTS && !ro.busy_now) begin
      fail($sformatf("busy_o low after %0d accepts", i + 1));
    end
  end
  reg_expect(RO_STATUS_ADDR, 32'h20);
  reg_expect(RO_LOST_ADDR, 32'(accepts - DERAND_SLOTS));
  ro.stall         = 0;
  ro.ready_percent = 100;
  for (int waited = 0; waited < 400 && ro.events < DERAND_SLOTS; waited++) wait_crossings(1);
  if (ro.events != DERAND_SLOTS)
    fail($sformatf("%0d events after recovery, expected %0d", ro.events, DERAND_SLOTS));
  wait_crossings(2);
  if (ro.busy_now) fail("busy_o still high after the sink recovered");
  reg_expect(RO_STATUS_ADDR, 32'(DERAND_SLOTS));
  timing.accept_request = 1;
  wait_crossings(40);
  drain_readout();
  if (ro.dropped_reported != accepts - DERAND_SLOTS) begin
    fail($sformatf(
         "events report %0d dropped accepts, expected %0d",
         ro.dropped_reported,
         accepts - DERAND_SLOTS
         ));
  end
  check_readout_counters(accepts - DERAND_SLOTS);
  stop_run();
endtask

task automatic test_timing();
  phy.random_skews();
  start_crossings(64);
  start_run();
  ro.ready_percent          = 70;
  timing.accept_denominator = 10;
  timing.accepts_on         = 1;
  wait_crossings(30);
  timing.combo_on_marker = 1;
  wait_boundary();
  wait_crossings(10);
  timing.strobe_glitch_phase = 4;
  wait_crossings(20);
  timing.orbit_glitch_bcn = 10;
  wait_crossings(80);
  timing.accepts_on = 0;
  drain_readout();
  reg_expect(STROBE_ERRORS_ADDR, 32'd1);
  reg_expect(ORBIT_ERRORS_ADDR, 32'd1);
  reg_expect(STATUS_ADDR, 32'hC, 32'hC);
  check_readout_counters(0);
  stop_run();
endtask

task automatic test_resets();
  logic [31:0] data;
  logic [31:0] old_value;
  logic [31:0] new_value;
  bit          err;
  bit          done;
  phy.random_skews();
  reg_write(L1_LATENCY_ADDR, 32'd40);
  start_crossings(64);
  start_run();
  ro.ready_percent          = 50;
  timing.accept_denominator = 8;
  timing.accepts_on         = 1;
  wait_crossings(40);

  // APB reset in the access phase of a write
  old_value = regs.current(OUT_SPY_CONFIG_ADDR);
  new_value = 32'h0123_0051 & regs.info(OUT_SPY_CONFIG_ADDR).mask;
  fork
    apb.access(1, OUT_SPY_CONFIG_ADDR, 32'h0123_0051, 4'hF, data, err, done);
    begin
      repeat (2) @(posedge pclk_i);
      apb.reset_assert();
    end
  join
  repeat (3) @(posedge pclk_i);
  apb.reset_release();
  reg_expect(ID_ADDR, ID_VALUE);
  reg_access(0, OUT_SPY_CONFIG_ADDR, '0, 4'h0, data, err, 1);
  if (data !== old_value && data !== new_value) begin
    fail($sformatf("abandoned write left OUT_SPY_CONFIG at %08x", data));
  end
  regs.commit(OUT_SPY_CONFIG_ADDR, data, 4'hF);

  // APB reset in the access phase of a read
  fork
    apb.access(0, ID_ADDR, '0, 4'h0, data, err, done);
    begin
      repeat (2) @(posedge pclk_i);
      apb.reset_assert();
    end
  join
  repeat (3) @(posedge pclk_i);
  apb.reset_release();
  reg_expect(L1_LATENCY_ADDR, 32'd40);
  wait_crossings(20);

  // Core reset in mid-traffic, with an access in flight
  gt.disarm();
  @(negedge clk_i);
  fork
    begin
      reg_access(0, ID_ADDR, '0, 4'h0, data, err, 1);
    end
    begin
      wait_cycles(1);
      @(negedge clk_i);
      core_reset_request = 1;
      timing.restart();
      @(posedge clk_i);
      core_in_reset = 1;
    end
  join
  timing.expected.delete();
  regs.reset_core();
  timing.orbit_length = ORBIT_LENGTH_RESET;
  reg_read(ID_ADDR, data);
  wait_cycles(20);
  @(negedge clk_i);
  core_reset_request = 0;
  @(posedge clk_i);
  core_in_reset = 0;
  reg_expect(ID_ADDR, ID_VALUE);
  reg_expect(L1_LATENCY_ADDR, L1_LATENCY_RESET);

  // Second run after the core reset
  reg_write(L1_LATENCY_ADDR, 32'd40);
  reg_write(READOUT_WINDOW_ADDR, 32'h1);
  start_crossings(64);
  start_run();
  check_lanes_locked();
  timing.accepts_on = 1;
  wait_crossings(120);
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);
  stop_run();
endtask

// The checker compares Ex and Ey with float64 only where neither sum is
// clamped, so the run goes on until the testbench's own sums have put enough
// crossings inside the 16-bit range. The margin covers the two crossings with a
// CRC error, whose failed lane the testbench sums do not leave out.
localparam int ACCURACY_CROSSINGS = 10000;
localparam int ACCURACY_MARGIN = 20;
localparam int ACCURACY_LIMIT = 30000;

function automatic bit accuracy_unclamped();
  longint column_sum[CORE_PHI];
  bit     tower_sat;
  longint sx;
  longint sy;
  esums_column_sums(column_sum, tower_sat);
  sx = 0;
  sy = 0;
  for (int column = 0; column < CORE_PHI; column++) begin
    sx += longint'(esums_cos[column]) * column_sum[column];
    sy += longint'(esums_sin[column]) * column_sum[column];
  end
  return esums_in_range(sx >>> TRIG_SHIFT) && esums_in_range(sy >>> TRIG_SHIFT);
endfunction

task automatic test_accuracy();
  int sent;
  int unclamped;
  bit second_fault;
  sent         = 0;
  unclamped    = 0;
  second_fault = 0;
  write_trig(1);
  phy.random_skews();
  phy.accuracy_mode = 1;
  start_crossings(100);
  start_run();
  phy.crc_faults[3] = 1;

  // Count each crossing once, at the falling edge after its arrays are drawn
  while (unclamped < ACCURACY_CROSSINGS + ACCURACY_MARGIN) begin
    @(negedge clk_i);
    if (!timing.crossing_start) continue;
    sent++;
    if (accuracy_unclamped()) unclamped++;
    if (!second_fault && unclamped >= ACCURACY_CROSSINGS / 2) begin
      phy.crc_faults[17%NUM_LANES] = 1;
      second_fault = 1;
    end
    if (sent == ACCURACY_LIMIT) begin
      fail($sformatf(
           "accuracy: %0d of %0d crossings unclamped, %0d needed",
           unclamped,
           sent,
           ACCURACY_CROSSINGS + ACCURACY_MARGIN
           ));
      break;
    end
  end
  note($sformatf(
       "accuracy: %0d crossings sent in the run, %0d unclamped by the testbench sums",
       sent,
       unclamped
       ));
  stop_run();
endtask

`include "tb_scen_ctrl.svh"
`include "tb_scen_corner.svh"
`include "tb_scen_esums.svh"
`include "tb_scen_spy.svh"
`include "tb_scen_timing_move.svh"
`include "tb_scen_align_faults.svh"
`include "tb_scen_spec.svh"
`include "tb_scen_reset.svh"

// ============================================================================
// tb_scen_align_faults.svh : lane faults across ALIGN_LATENCY copies
// ============================================================================

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit align_faults_test_cycles(string name, output longint cycles);
  case (name)
    "align_faults":   cycles = 30000;
    "align_playback": cycles = 40000;
    default: begin
      cycles = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

task automatic run_align_faults_test(string name, output bit found);
  found = 1;
  case (name)
    "align_faults":   test_align_faults();
    "align_playback": test_align_playback();
    default:          found = 0;
  endcase
endtask

// Lowered, raised, lowered and raised again, by 6, 5, 4 and 5 cycles
localparam int ALIGN_STEPS = 4;
localparam int ALIGN_STEP_VALUES[ALIGN_STEPS] = '{28, 33, 29, 34};

// Faulty lanes are drawn from 1 up, so that lane 0 keeps the playback crossing number
function automatic int pick_lane(ref int taken[$]);
  int lane;
  do lane = $urandom_range(NUM_LANES - 1, 1); while (lane inside {taken});
  taken.push_back(lane);
  return lane;
endfunction

// ALIGN_LATENCY and LANE_ENABLE0 for the next copy, written ten crossings after a boundary
task automatic write_align_step(int step, int off_lane);
  logic [31:0] enable;
  enable = (step % 2 == 0) ? ~(32'd1 << off_lane) : 32'hFFFF_FFFF;
  wait_boundary();
  wait_crossings(10);
  reg_write(ALIGN_LATENCY_ADDR, 32'(ALIGN_STEP_VALUES[step]));
  reg_write(LANE_ENABLE0_ADDR, enable);
endtask

task automatic expect_copied(int step);
  if (timing.active.align_latency != 6'(ALIGN_STEP_VALUES[step]))
    fail("testbench did not copy ALIGN_LATENCY at the boundary after the write");
  note($sformatf("ALIGN_LATENCY %0d copied at crossing %0d", ALIGN_STEP_VALUES[step],
                 timing.crossings - 1));
endtask

task automatic other_lanes_clean(int skip_a, int skip_b);
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (!(lane inside {skip_a, skip_b})) check_lane_clean(lane);
  end
endtask

// Accepts after the last copy, whose records the reference model compares
task automatic run_with_accepts();
  start_run();
  ro.ready_percent          = 70;
  timing.accept_denominator = 20;
  timing.accepts_on         = 1;
  wait_crossings(150);
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);
  stop_run();
endtask

// ----------------------------------------------------------------------------
// Link faults around the copies
// ----------------------------------------------------------------------------
// Two CRC errors and four lost frames fall on crossings in flight at each copy,
// at offsets that move by one crossing from copy to copy. The loss lane drops
// lock after BCN_ERR_LIMIT crossing-number errors and relocks once frames return.
task automatic test_align_faults();
  int crc_lane;
  int loss_lane;
  int off_lane;
  int taken[$];
  int crc_frames = 2;
  int loss_frames = 4;
  bit lower;

  phy.random_skews();
  crc_lane  = pick_lane(taken);
  loss_lane = pick_lane(taken);
  off_lane  = pick_lane(taken);
  note($sformatf("CRC lane %0d, loss lane %0d, lane %0d disabled at every other copy",
                 crc_lane, loss_lane, off_lane));
  write_thresholds();
  write_trig(0);
  write_calibration(16);
  reg_write(ALIGN_LATENCY_ADDR, 32'd34);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  follow_min = FOLLOW_FRAMES;
  start_crossings(64);
  wait_crossings(20);
  check_lanes_locked();
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);

  for (int step = 0; step < ALIGN_STEPS; step++) begin
    lower = step % 2 == 0;
    write_align_step(step, off_lane);

    // Faults on the frames of the last crossings before the copy
    wait_for_bcn(timing.orbit_length - 6 + step);
    phy.crc_faults[crc_lane] = crc_frames;
    wait_crossings(1);
    phy.loss_frames[loss_lane] = loss_frames;
    wait_boundary();
    expect_copied(step);

    // Counters of this copy alone, once the loss lane has relocked
    wait_crossings(14);
    check_lanes_locked();

    // A lower may leave one crossing unread, whose status is then counted or not
    if (lower) begin
      check_lane_counter(crc_lane, LANE_CRC_OFS, crc_frames - 1, crc_frames);
    end else begin
      reg_expect(lane_reg(crc_lane, LANE_CRC_OFS), 32'(crc_frames));
    end
    reg_expect(lane_reg(crc_lane, LANE_MARKER_OFS), 32'd0);
    reg_expect(lane_reg(crc_lane, LANE_BCN_OFS), 32'd0);
    reg_expect(lane_reg(crc_lane, LANE_ALIGN_OFS), 32'd0);
    reg_expect(lane_reg(crc_lane, LANE_UNLOCKED_OFS), 32'd0);
    reg_expect(lane_reg(loss_lane, LANE_CRC_OFS), 32'd0);
    reg_expect(lane_reg(loss_lane, LANE_MARKER_OFS), 32'd0);
    check_lane_counter(loss_lane, LANE_BCN_OFS, BCN_ERR_LIMIT_RESET, COUNTER_MAX);
    reg_expect(lane_reg(loss_lane, LANE_ALIGN_OFS), 32'd0);
    check_lane_counter(loss_lane, LANE_UNLOCKED_OFS, 1, COUNTER_MAX);
    other_lanes_clean(crc_lane, loss_lane);
    reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
  end

  run_with_accepts();
endtask

// ----------------------------------------------------------------------------
// Playback in place of the links across the copies
// ----------------------------------------------------------------------------
// The input spy captures 16 crossings, one of them with a CRC error on one lane,
// and plays them in a loop while ALIGN_LATENCY and LANE_ENABLE0 are copied. The
// CRC frame then comes back every 16 crossings, whatever the copy.
task automatic test_align_playback();
  int     crc_lane;
  int     off_lane;
  int     taken[$];
  int     crc_entries;
  int     crc_lanes[$];
  int     plays;
  longint cleared;
  frame_t frame;

  phy.random_skews();
  crc_lane = pick_lane(taken);
  off_lane = pick_lane(taken);
  note($sformatf("CRC lane %0d, lane %0d disabled at every other copy", crc_lane, off_lane));
  write_thresholds();
  write_trig(0);
  write_calibration(16);
  reg_write(ALIGN_LATENCY_ADDR, 32'd34);
  follow_min = FOLLOW_FRAMES;
  start_crossings(64);
  wait_crossings(20);
  check_lanes_locked();

  // Capture with one CRC error a few crossings before the trigger
  reg_write(IN_SPY_CONFIG_ADDR, 32'h0000_0080);
  reg_write(SPY_CONTROL_ADDR, 32'(1) << SPY_IN_ARM_BIT);
  wait_crossings(20);
  phy.crc_faults[crc_lane] = 1;
  wait_crossings(2);
  reg_write(SPY_CONTROL_ADDR, 32'(1) << SPY_IN_TRIGGER_BIT);
  wait_spy_stopped(1, 0, 40);
  crc_lanes.push_back(crc_lane);
  read_in_spy_lanes(crc_lanes);
  crc_entries = 0;
  for (int entry = 0; entry < IN_SPY_ENTRIES; entry++) begin
    frame = spy_frame(entry, crc_lane);
    if (frame_crc_field(frame) != link_crc(frame)) crc_entries++;
  end
  if (crc_entries != 1) begin
    fail($sformatf("input spy holds %0d frames with a CRC error on lane %0d, expected 1",
                   crc_entries, crc_lane));
  end

  // Links silenced, playback on, counters cleared once every lane has relocked
  for (int lane = 0; lane < NUM_LANES; lane++) phy.loss_frames[lane] = 1 << 20;
  wait_crossings(12);
  reg_write(PLAYBACK_ADDR, 32'h1);
  wait_crossings(20);
  check_lanes_locked();
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
  cleared = timing.crossings;

  // The CRC entry is read once in every 16 crossings, at either value of a copy.
  // The reads are not timed to the crossing, so the count may be one off at each
  // end, and one lower at a lower ALIGN_LATENCY.
  for (int step = 0; step < ALIGN_STEPS; step++) begin
    write_align_step(step, off_lane);
    wait_boundary();
    expect_copied(step);
    wait_crossings(16);
    check_lanes_locked();
    plays = int'(timing.crossings - cleared) / IN_SPY_ENTRIES;
    check_lane_counter(crc_lane, LANE_CRC_OFS, plays - 1 - (step % 2 == 0 ? 1 : 0), plays + 1);
    other_lanes_clean(crc_lane, crc_lane);
    reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
    cleared = timing.crossings;
  end

  // Links back
  reg_write(PLAYBACK_ADDR, 32'h0);
  for (int lane = 0; lane < NUM_LANES; lane++) phy.loss_frames[lane] = 0;
  wait_crossings(30);
  check_lanes_locked();
  run_with_accepts();
endtask

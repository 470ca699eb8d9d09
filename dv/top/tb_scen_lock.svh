// ============================================================================
// tb_scen_lock.svh : lane lock at small BCN_ERR_LIMIT
// ============================================================================

// verilog_format: off
localparam int LOCK_ORBIT       = 32;
localparam int LOCK_LOSS_START  = 3;
localparam int LOCK_LOSS_MID    = 2;
localparam int LOCK_CRC_MID     = 3;
localparam int LOCK_SETTLE      = 24;
localparam int LOCK_DEADLINE    = 4;
localparam int LOCK_NUM_SKEWS   = 17;
localparam int LOCK_MAX_GOOD    = 3;
localparam int LOCK_MAX_LIMIT   = 2;
localparam int LOCK_STOP_DELAY  = 2;
localparam int LOCK_STOP_MARGIN = CROSSING_CYCLES;
localparam int LOCK_LAST_READ   = 8;
// verilog_format: on

int lock_latencies[3] = '{29, 30, 34};

// Skews taken after the first loss, per LOCK_GOOD and BCN_ERR_LIMIT
bit lock_skew_seen[LOCK_MAX_GOOD][LOCK_MAX_LIMIT][LOCK_NUM_SKEWS];

// Per lane: crossing of the last planned fault, its length in frames, the first
// good crossing after it and the one after the fault before
bit     lock_watching;
bit     lock_monitor_on;
longint lock_fault     [NUM_LANES];
int     lock_fault_len [NUM_LANES];
longint lock_good_from [NUM_LANES];
longint lock_prev_good [NUM_LANES];
bit     lock_late      [NUM_LANES];
int     lock_bcn_expect[NUM_LANES];
int     lock_good_now;
longint lock_frames_judged;
longint lock_relocks;

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit lock_test_cycles(string name, output longint cycles);
  case (name)
    "lock_limit": cycles = 160000;
    default: begin
      cycles = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

task automatic run_lock_test(string name, output bit found);
  found = 1;
  case (name)
    "lock_limit": test_lock_limit();
    default:      found = 0;
  endcase
endtask

// ----------------------------------------------------------------------------
// Output frame monitor
// ----------------------------------------------------------------------------
// Crossing index of a frame, found by its labels in the recent history
function automatic longint lock_frame_crossing(int data_bcn, longint data_orbit);
  int index;
  for (int back = 0; back < 64; back++) begin
    index = (timing.seq - back + SEQ_COUNT) % SEQ_COUNT;
    if (timing.hist_crossing[index] >= 0 && timing.hist_bcn[index] == data_bcn &&
        timing.hist_orbit[index] == data_orbit)
      return timing.hist_crossing[index];
  end
  return -1;
endfunction

// From the first good crossing after a planned fault on, every crossing of the
// lane must be good, and that first good crossing must come within the fault,
// LOCK_GOOD frames and LOCK_DEADLINE more
function automatic void lock_judge(out_frame_t frame);
  longint     crossing;
  lane_mask_t mask;
  crossing = lock_frame_crossing(frame.data_bcn, frame.data_orbit);
  if (crossing < 0) begin
    fail($sformatf("output frame of data BCN %0d orbit %0d has no crossing", frame.data_bcn,
                   frame.data_orbit));
    return;
  end
  mask = gt.failed_lanes(frame);
  lock_frames_judged++;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (lock_fault[lane] < 0) continue;

    // Frames in flight from before the fault
    if (crossing < lock_fault[lane]) begin
      if (lock_prev_good[lane] >= 0 && crossing > lock_prev_good[lane] && mask[lane])
        fail($sformatf("lane %0d failed in crossing %0d, after its good crossing %0d",
                       lane, crossing, lock_prev_good[lane]));
      continue;
    end

    if (lock_good_from[lane] < 0) begin
      if (!mask[lane]) begin
        lock_good_from[lane] = crossing;
        lock_relocks++;
      end else if (!lock_late[lane] &&
                   crossing >= lock_fault[lane] + lock_fault_len[lane] + lock_good_now + LOCK_DEADLINE) begin
        lock_late[lane] = 1;
        fail($sformatf("lane %0d still failed in crossing %0d, %0d after its fault of %0d frames",
                       lane, crossing, crossing - lock_fault[lane], lock_fault_len[lane]));
      end
    end else if (mask[lane]) begin
      fail($sformatf("lane %0d failed in crossing %0d, after its first good crossing %0d",
                     lane, crossing, lock_good_from[lane]));
    end
  end
endfunction

task automatic lock_monitor();
  longint seen;
  seen = gt.frames;
  while (lock_monitor_on) begin
    @(negedge clk_i);
    if (gt.frames == seen) continue;
    seen = gt.frames;
    if (lock_watching) lock_judge(gt.recent[gt.recent.size()-1]);
  end
endtask

function automatic void lock_plan_fault(int lane, longint crossing, int frames);
  lock_prev_good[lane] = lock_good_from[lane];
  lock_fault[lane]     = crossing;
  lock_fault_len[lane] = frames;
  lock_good_from[lane] = -1;
  lock_late[lane]      = 0;
endfunction

// ----------------------------------------------------------------------------
// Counters of every lane
// ----------------------------------------------------------------------------
// LANE_BCN counts only the crossing-number errors of the planned losses, which
// is BCN_ERR_LIMIT or the loss length, whichever is smaller. The reads of the
// crossings received before each lock are unlocked crossings.
task automatic lock_check_counters();
  logic [31:0] value;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    reg_expect(lane_reg(lane, LANE_STATUS_OFS), 32'(LANE_LOCKED));
    reg_expect(lane_reg(lane, LANE_BCN_OFS), 32'(lock_bcn_expect[lane]));
    reg_expect(lane_reg(lane, LANE_MARKER_OFS), 32'd0);
    reg_expect(lane_reg(lane, LANE_ALIGN_OFS), 32'd0);
    reg_read(lane_reg(lane, LANE_CRC_OFS), value);
    reg_read(lane_reg(lane, LANE_UNLOCKED_OFS), value);
    if (value == 0) fail($sformatf("lane %0d counted no unlocked crossing after its fault", lane));
  end
endtask

task automatic lock_check_relocked();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (lock_good_from[lane] < 0) begin
      fail($sformatf("lane %0d has no good crossing after its fault at crossing %0d", lane,
                     lock_fault[lane]));
    end
  end
endtask

// ----------------------------------------------------------------------------
// STOP clear of the orbit boundaries
// ----------------------------------------------------------------------------
// The STOP is written LOCK_STOP_DELAY crossings after a boundary, and its
// transfer must stay a crossing away from that boundary and the next. It then
// meets no boundary, so the run must read STOPPING up to the next boundary and
// IDLE after it. Accepts in a crossing just after the STOP, the last one
// before the boundary, the boundary crossing and the one after it must all be
// ignored.
task automatic lock_stop(int step);
  longint boundary_cycle;
  longint next_index;
  longint next_cycle;
  longint setup;
  longint ready;
  longint events;
  logic [31:0] value;

  wait_boundary();
  boundary_cycle = timing.hist_cycle[timing.seq];
  next_index = timing.crossings - 1 + LOCK_ORBIT;
  next_cycle = boundary_cycle + LOCK_ORBIT * CROSSING_CYCLES;
  wait_crossings(LOCK_STOP_DELAY);

  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);
  setup = apb.setup_cycle;
  ready = cycle_at($time);
  note($sformatf(
       "setting %0d: STOP in cycles %0d to %0d, boundaries at %0d and %0d",
       step,
       setup,
       ready,
       boundary_cycle,
       next_cycle
       ));
  if (setup < boundary_cycle + LOCK_STOP_MARGIN || ready + LOCK_STOP_MARGIN > next_cycle) begin
    fail($sformatf(
         "setting %0d: STOP in cycles %0d to %0d is not clear of the boundaries at %0d and %0d",
         step,
         setup,
         ready,
         boundary_cycle,
         next_cycle
         ));
  end
  if (timing.state != RUN_STOPPING)
    fail($sformatf("setting %0d: testbench run state is not STOPPING", step));

  events = ro.events;
  timing.accept_plan[timing.crossings+1] = 1;
  timing.accept_plan[next_index-1] = 1;
  timing.accept_plan[next_index] = 1;
  timing.accept_plan[next_index+1] = 1;
  reg_expect(STATUS_ADDR, 32'(timing.state), 32'h3);
  check_readout_counters(0);

  // Last reads before the boundary
  wait_crossing_index(next_index - LOCK_LAST_READ);
  reg_expect(STATUS_ADDR, 32'(timing.state), 32'h3);
  reg_read(EVENT_COUNT_ADDR, value);
  if (value != 32'(timing.event_count)) begin
    fail($sformatf(
         "setting %0d: EVENT_COUNT %0d in STOPPING, expected %0d", step, value, timing.event_count
         ));
  end
  ready = cycle_at($time);
  if (ready >= next_cycle) begin
    fail($sformatf(
         "setting %0d: reads in STOPPING ended in cycle %0d, after the boundary at %0d",
         step,
         ready,
         next_cycle
         ));
  end

  // IDLE from the next boundary on
  wait_crossing_index(next_index);
  if (timing.hist_cycle[timing.seq] != next_cycle || timing.bcn != 0) begin
    fail($sformatf(
         "setting %0d: crossing at %0d has BCN %0d, expected a boundary at %0d",
         step,
         timing.hist_cycle[timing.seq],
         timing.bcn,
         next_cycle
         ));
  end
  if (timing.state != RUN_IDLE)
    fail($sformatf("setting %0d: testbench run state is not IDLE", step));
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'(timing.state), 32'h3);
  check_readout_counters(0);
  if (ro.events != events || timing.expected.size() != 0) begin
    fail($sformatf(
         "setting %0d: %0d events and %0d accepts queued after the STOP",
         step,
         ro.events - events,
         timing.expected.size()
         ));
  end
endtask

// ----------------------------------------------------------------------------
// One setting
// ----------------------------------------------------------------------------
// In IDLE the setting is written and copied, and START brings RUNNING with
// accepts. Every lane then loses LOCK_LOSS_START frames and takes a new skew,
// so all of them relock from HUNT. In mid-run, half of the lanes lose
// LOCK_LOSS_MID frames and the others drop by LOCK_BAD frames with a CRC
// error, and relock again.
task automatic lock_setting(int step, int limit, int lock_good, int align, int first_skew);
  longint first;
  gt.disarm();
  reg_write(ALIGN_LATENCY_ADDR, 32'(align));
  reg_write(LOCK_GOOD_ADDR, 32'(lock_good));
  reg_write(BCN_ERR_LIMIT_ADDR, 32'(limit));
  lock_good_now = lock_good;
  wait_boundary();
  start_run();
  ro.ready_percent          = 100;
  timing.accept_denominator = 4;
  timing.accepts_on         = 1;

  // Every lane back to HUNT
  relock_wait_start(timing.crossings + 2);
  first = timing.crossings;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    phy.loss_frames[lane] = LOCK_LOSS_START;
    phy.skew[lane]        = (lane + first_skew) % LOCK_NUM_SKEWS;
    lock_bcn_expect[lane] = (limit < LOCK_LOSS_START) ? limit : LOCK_LOSS_START;
    lock_plan_fault(lane, first, LOCK_LOSS_START);
    lock_skew_seen[lock_good-1][limit-1][phy.skew[lane]] = 1;
  end
  lock_watching = 1;
  note($sformatf(
       "setting %0d: BCN_ERR_LIMIT %0d, LOCK_GOOD %0d, ALIGN_LATENCY %0d, all lanes lost from crossing %0d",
       step, limit, lock_good, align, first));
  wait_crossings(LOCK_SETTLE);
  lock_check_relocked();
  lock_check_counters();

  // Half by lane loss, half by CRC errors
  relock_wait_start(timing.crossings + 2);
  first = timing.crossings;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if ((lane + step) % 2 == 0) begin
      phy.loss_frames[lane] = LOCK_LOSS_MID;
      lock_bcn_expect[lane] += (limit < LOCK_LOSS_MID) ? limit : LOCK_LOSS_MID;
      lock_plan_fault(lane, first, LOCK_LOSS_MID);
    end else begin
      phy.crc_faults[lane] = LOCK_CRC_MID;
      lock_plan_fault(lane, first, LOCK_CRC_MID);
    end
  end
  note($sformatf("setting %0d: mid-run faults from crossing %0d", step, first));
  wait_crossings(LOCK_SETTLE);
  lock_check_relocked();
  lock_check_counters();

  // Queue empty before the STOP, so that no accept meets it
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);
  wait_crossings(4);
  lock_stop(step);
  lock_watching = 0;
endtask

task automatic test_lock_limit();
  int step;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    lock_fault[lane]     = -1;
    lock_good_from[lane] = -1;
    lock_prev_good[lane] = -1;
    phy.skew[lane]       = lane % LOCK_NUM_SKEWS;
  end
  foreach (lock_skew_seen[good, limit, skew]) lock_skew_seen[good][limit][skew] = 0;
  lock_watching      = 0;
  lock_frames_judged = 0;
  lock_relocks       = 0;
  apb.log_setup      = 1;
  write_thresholds();
  write_trig(0);
  reg_write(L1_LATENCY_ADDR, 32'd40);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  start_crossings(LOCK_ORBIT);
  lock_monitor_on = 1;
  fork
    lock_monitor();
  join_none

  // The three latencies of one LOCK_GOOD and BCN_ERR_LIMIT take consecutive
  // runs of lanes through the skews, so that every skew from 0 to 16 relocks
  // at each pair on a build of six or more lanes
  step = 0;
  for (int limit = 1; limit <= LOCK_MAX_LIMIT; limit++) begin
    for (int lock_good = 1; lock_good <= LOCK_MAX_GOOD; lock_good++) begin
      foreach (lock_latencies[k]) begin
        lock_setting(step, limit, lock_good, lock_latencies[k],
                     NUM_LANES * k + 7 * (lock_good - 1) + 5 * (limit - 1));
        step++;
      end
    end
  end
  lock_monitor_on = 0;
  foreach (lock_skew_seen[good, limit, skew]) begin
    if (!lock_skew_seen[good][limit][skew])
      fail($sformatf("no lane took skew %0d with LOCK_GOOD %0d and BCN_ERR_LIMIT %0d", skew,
                     good + 1, limit + 1));
  end
  note($sformatf("%0d frames judged, %0d relocks seen", lock_frames_judged, lock_relocks));
  if (lock_relocks != step * 2 * NUM_LANES)
    fail($sformatf("%0d relocks seen, %0d planned", lock_relocks, step * 2 * NUM_LANES));
endtask

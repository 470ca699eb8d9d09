// ============================================================================
// tb_scen_timing_move.svh : phase moves, run-edge accepts, orbit-length writes
// ============================================================================

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit timing_move_test_cycles(string name, output longint cycles);
  case (name)
    "phase_move_run": cycles = 40000;
    "run_edge_accept": cycles = 40000;
    "orbit_length_phase": cycles = 60000;
    "align_latency_change", "align_latency_counters": cycles = 30000;
    default: begin
      cycles = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

task automatic run_timing_move_test(string name, output bit found);
  found = 1;
  case (name)
    "phase_move_run":         test_phase_move_run();
    "run_edge_accept":        test_run_edge_accept();
    "orbit_length_phase":     test_orbit_length_phase();
    "align_latency_change":   test_align_latency_change(0);
    "align_latency_counters": test_align_latency_change(1);
    default:                  found = 0;
  endcase
endtask

// Returns once crossing `index` has started
task automatic wait_crossing_index(longint index);
  int waited;
  waited = 0;
  while (timing.crossings <= index) begin
    @(posedge clk_i);
    waited++;
    if (waited > CROSSING_CYCLES * 4000) begin
      fail($sformatf("crossing %0d never came", index));
      return;
    end
  end
endtask

// The reference model needs this many compared frames, an orbit boundary and a
// jet sum after every cut crossing or ALIGN_LATENCY change
localparam int FOLLOW_FRAMES = 50;

// ----------------------------------------------------------------------------
// Phase moves in RUNNING
// ----------------------------------------------------------------------------
// Accepts around crossing `cut`, which the move cuts short. With L1_LATENCY 16
// and PRE = POST = 1, an accept at cut + 15 to cut + 17 reads the row of the
// cut crossing.
function automatic void plan_move_accepts(int pattern, longint cut);
  longint offsets[$];
  case (pattern % 4)
    0: offsets = '{-1, 0, 1, 2, 16};
    1: offsets = '{0, 1, 15};
    2: offsets = '{1, 17};
    default: offsets = '{0, 1, 2, 16};
  endcase
  foreach (offsets[i]) timing.accept_plan[cut+offsets[i]] = 1;
endfunction

task automatic test_phase_move_run();
  int     amounts[8] = '{4, 1, 6, 8, 7, 2, 5, 3};
  longint cut;
  longint moves;
  longint taken_before;
  longint drops_before;

  // Skews leave room for the link frames to fall up to eight cycles behind the strobe
  for (int lane = 0; lane < NUM_LANES; lane++) phy.skew[lane] = $urandom_range(8, 0);
  write_thresholds();
  write_trig(0);
  write_calibration(16);
  reg_write(STROBE_CONFIRM_ADDR, 32'd1);
  timing.strobe_confirm = 1;
  reg_write(L1_LATENCY_ADDR, L1_LATENCY_MIN);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  follow_min = FOLLOW_FRAMES;
  start_crossings(64);
  start_run();
  timing.strobe_errors      = 0;
  ro.ready_percent          = 80;
  timing.accept_denominator = 30;
  timing.accepts_on         = 1;
  wait_crossings(30);

  // One move per amount, each with accepts on both sides of the cut. Moves are
  // 66 crossings apart, so more than an orbit of frames follows each cut.
  foreach (amounts[i]) begin
    timing.accepts_on = 0;
    wait_crossings(3);
    gt.disarm();
    cut = timing.crossings + 3;
    plan_move_accepts(i, cut);
    timing.advance_plan[cut] = amounts[i];
    moves                    = timing.phase_moves;
    taken_before             = timing.accepts_sent;
    drops_before             = timing.close_drops;
    wait_crossing_index(cut + 2);
    if (timing.phase_moves != moves + 1) begin
      fail($sformatf("strobe advance of %0d cycles moved the phase %0d times", amounts[i],
                     timing.phase_moves - moves));
    end
    wait_crossing_index(cut + 20);
    note($sformatf("move by %0d: crossing %0d cut to %0d cycles, %0d accepts taken, %0d dropped",
                   amounts[i], cut, CROSSING_CYCLES - amounts[i],
                   timing.accepts_sent - taken_before, timing.close_drops - drops_before));
    gt.arm();
    timing.accepts_on = 1;
    wait_crossings(40);
  end
  if (timing.close_drops != 6) begin
    fail($sformatf("%0d accepts expected to be dropped as too close, planned 6",
                   timing.close_drops));
  end

  // Normal accepts after the moves
  wait_crossings(300);
  timing.accepts_on = 0;
  drain_readout();
  reg_expect(STROBE_ERRORS_ADDR, 32'(timing.strobe_errors));
  reg_expect(STATUS_ADDR, 32'hC, 32'hC);
  check_readout_counters(timing.close_drops);
  stop_run();
endtask

// ----------------------------------------------------------------------------
// Accepts in the crossings that enter RUNNING and leave STOPPING
// ----------------------------------------------------------------------------
task automatic test_run_edge_accept();
  longint edge_index;
  longint sent_before;
  longint events_before;
  apb.log_setup = 1;
  phy.random_skews();
  write_thresholds();
  reg_write(L1_LATENCY_ADDR, L1_LATENCY_MIN);
  reg_write(READOUT_WINDOW_ADDR, 32'h1);
  start_crossings(64);
  wait_crossings(20);
  gt.arm();
  ro.ready_percent = 70;
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
  events_at_clear = ro.events;

  for (int round = 0; round < 2; round++) begin
    sent_before   = timing.accepts_sent;
    events_before = ro.events;

    // START after a boundary, the next boundary copies and the one after enters RUNNING
    wait_boundary();
    wait_crossings(2);
    reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT);
    wait_boundary();
    wait_for_bcn(timing.orbit_length - 3);
    edge_index = timing.crossings + 2;
    timing.accept_plan[edge_index-1] = 1;
    timing.accept_plan[edge_index]   = 1;
    timing.accept_plan[edge_index+1] = 1;
    wait_crossing_index(edge_index + 1);
    if (timing.state != RUN_RUNNING) fail("testbench run state is not RUNNING after two boundaries");
    if (timing.accepts_sent - sent_before != 2) begin
      fail($sformatf("testbench took %0d of the accepts around the RUNNING entry, expected 2",
                     timing.accepts_sent - sent_before));
    end
    wait_crossings(2);
    reg_expect(STATUS_ADDR, 32'(RUN_RUNNING), 32'h3);

    // STOP after a boundary, accepts in the last STOPPING crossing and the two after it
    wait_boundary();
    wait_crossings(2);
    reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);
    wait_for_bcn(timing.orbit_length - 3);
    edge_index = timing.crossings + 2;
    timing.accept_plan[edge_index-1] = 1;
    timing.accept_plan[edge_index]   = 1;
    timing.accept_plan[edge_index+1] = 1;
    wait_crossing_index(edge_index + 1);
    if (timing.state != RUN_IDLE) fail("testbench run state is not IDLE after the STOP boundary");
    if (timing.accepts_sent - sent_before != 2) begin
      fail($sformatf("testbench took %0d accepts around the STOPPING exit, expected none",
                     timing.accepts_sent - sent_before - 2));
    end
    drain_readout();
    wait_crossings(20);
    if (ro.events - events_before != 2) begin
      fail($sformatf("round %0d: %0d events, expected 2 (RUNNING entry and the crossing after)",
                     round, ro.events - events_before));
    end
    reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
  end
  check_readout_counters(0);
endtask

// ----------------------------------------------------------------------------
// ORBIT_LENGTH writes in IDLE at every phase of a crossing
// ----------------------------------------------------------------------------
// The testbench cannot tell which crossing first uses the new length, so its own
// BCN may end one crossing away from the design's. The lanes are disabled and the
// markers stopped, so the link crossing numbers and markers cannot disturb the
// design, and the reference model checks every frame label.
task automatic test_orbit_length_phase();
  int long_length = 200;
  int from_bcn = 40;
  int lengths[2];
  lengths[0]    = from_bcn + 1;
  lengths[1]    = 20;
  apb.log_setup = 1;
  phy.random_skews();
  reg_write(BCN_OFFSET_ADDR, 32'd3);
  reg_write(LANE_ENABLE0_ADDR, 32'h0);
  reg_write(LANE_ENABLE1_ADDR, 32'h0);
  start_crossings(long_length);
  timing.markers_off = 1;
  wait_crossings(20);
  gt.arm();
  wait_crossings(20);
  gt.disarm();

  // BCN at the new ORBIT_LENGTH - 1, then above it, each at nine write phases
  foreach (lengths[k]) begin
    for (int phase = 0; phase < CROSSING_CYCLES; phase++) begin
      wait_for_bcn(from_bcn);
      wait_cycles(phase);
      reg_write(ORBIT_LENGTH_ADDR, 32'(lengths[k]));
      wait_for_bcn(5);
      reg_write(ORBIT_LENGTH_ADDR, 32'(long_length));
    end
  end
  wait_crossings(20);
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
endtask

// ----------------------------------------------------------------------------
// ALIGN_LATENCY changes while crossings flow
// ----------------------------------------------------------------------------
// A lower ALIGN_LATENCY moves T0 of the first crossing after the copy closer
// than nine cycles to the one before it, and a higher one moves it further
// away. The reference model leaves out the crossings in flight at each copy and
// compares every later frame, its sums included, up to the next change.
// Every value from 28 to 34 serves skews of 0 to 16, so one read of a crossing
// at either value finds its frame. With counters set, every lane counter must
// read 0 after each change.
task automatic test_align_latency_change(bit counters);
  int latencies[4] = '{28, 31, 29, 34};
  phy.random_skews();
  write_thresholds();
  write_trig(0);
  write_calibration(16);
  reg_write(ALIGN_LATENCY_ADDR, 32'd34);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  follow_min = FOLLOW_FRAMES;
  start_crossings(64);
  wait_crossings(20);
  check_lanes_locked();
  if (counters) reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);

  // One change per orbit pair, written ten crossings after a boundary
  foreach (latencies[i]) begin
    wait_boundary();
    wait_crossings(10);
    reg_write(ALIGN_LATENCY_ADDR, 32'(latencies[i]));
    wait_boundary();
    note($sformatf("ALIGN_LATENCY %0d copied at crossing %0d", latencies[i],
                   timing.crossings - 1));
    if (timing.active.align_latency != 6'(latencies[i]))
      fail("testbench did not copy ALIGN_LATENCY at the boundary after the write");

    // Counters of this change alone
    if (counters) begin
      wait_crossings(10);
      check_lanes_locked();
      check_lane_counters_zero();
      reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
    end
  end

  // A run after the last change, with accepts whose records the model compares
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

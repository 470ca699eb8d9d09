// ============================================================================
// tb_scen_ctrl.svh : control, timing, spy and playback scenarios
// ============================================================================

localparam int IN_SPY_ENTRIES = 16;
localparam int OUT_SPY_ENTRIES = 32;
localparam int IN_SPY_WORDS = 2 * NUM_LANES;
localparam int OUT_SPY_WORDS = 2 * NUM_OUT_LANES;

logic [31:0] in_spy_image[IN_SPY_ENTRIES * WORDS_PER_FRAME][IN_SPY_WORDS];

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit ctrl_test_cycles(string name, output longint cycles);
  case (name)
    "ctrl_states": cycles = 40000;
    "ctrl_flywheel": cycles = 40000;
    "ctrl_resets": cycles = 40000;
    default: begin
      cycles = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

task automatic run_ctrl_test(string name);
  case (name)
    "ctrl_states":   test_ctrl_states();
    "ctrl_flywheel": test_ctrl_flywheel();
    "spy":           test_spy();
    "playback":      test_playback();
    "ctrl_resets":   test_ctrl_resets();
    default:         ;
  endcase
endtask

// ----------------------------------------------------------------------------
// Run states
// ----------------------------------------------------------------------------
// Every write below is refused outside IDLE and must change nothing
task automatic refused_writes(run_state_e state);
  logic [31:0] data;
  reg_expect(STATUS_ADDR, 32'(state), 32'h3);
  reg_write(BCN_OFFSET_ADDR, 32'd2);
  reg_write(ALIGN_LATENCY_ADDR, 32'd33);
  reg_write(LANE_ENABLE0_ADDR, 32'h0);
  reg_write(JET_SEED_THRESHOLD_ADDR, 32'd5);
  reg_write(EG_SEED_THRESHOLD_ADDR, 32'h0, 4'h0);
  reg_write(L1_LATENCY_ADDR, 32'd50);
  reg_write(READOUT_WINDOW_ADDR, 32'h1);
  reg_write(CAL_BASE + 20'h10, 32'h0);
  reg_write(TRIG_BASE + 20'h8, 32'h7FF);
  reg_write(ORBIT_LENGTH_ADDR, 32'd100);
  reg_write(STROBE_CONFIRM_ADDR, 32'd5);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT);
  if (state != RUN_RUNNING) reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);
  reg_read(JET_SEED_THRESHOLD_ADDR, data);
  reg_read(CAL_BASE + 20'h10, data);
  reg_read(ORBIT_LENGTH_ADDR, data);
  reg_write(OUT_SPY_CONFIG_ADDR, 32'h0000_0010);
endtask

task automatic ignored_accept();
  longint events_before;
  events_before         = ro.events;
  timing.accept_request = 1;
  wait_crossings(1);
  if (timing.expected.size() != 0) fail("testbench took an accept outside RUNNING");
  if (ro.events != events_before) fail("an event left while the accept was being ignored");
endtask

task automatic test_ctrl_states();
  phy.random_skews();
  write_trig(0);
  write_calibration(24);
  start_crossings(200);
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);

  // Settings written after the last IDLE copy and followed at once by START
  wait_boundary();
  wait_crossings(2);
  reg_write(JET_SEED_THRESHOLD_ADDR, 32'd50);
  reg_write(EG_SEED_THRESHOLD_ADDR, 32'd20);
  reg_write(HT_THRESHOLD_ADDR, 32'd80);
  reg_write(TRIG_BASE, 32'd1000);
  reg_write(CAL_BASE + REG_ADDR_W'(8 * (NUM_TOWERS / 2)), 32'(100) << CAL_GAIN_LSB);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT);
  if (timing.state != RUN_STARTING) fail("testbench run state is not STARTING after START");
  refused_writes(RUN_STARTING);
  ignored_accept();

  // First boundary copies, the second enters RUNNING
  wait_boundary();
  wait_crossings(2);
  if (timing.state != RUN_STARTING) fail("testbench left STARTING at the copy");
  refused_writes(RUN_STARTING);
  wait_boundary();
  wait_crossings(2);
  refused_writes(RUN_RUNNING);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
  events_at_clear = ro.events;
  gt.arm();
  ro.ready_percent          = 50;
  timing.accept_denominator = 15;
  timing.accepts_on         = 1;
  wait_crossings(150);
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);

  // STOP right after a boundary leaves a whole orbit in STOPPING
  wait_boundary();
  wait_crossings(2);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);
  refused_writes(RUN_STOPPING);
  ignored_accept();
  wait_boundary();
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
  reg_write(JET_SEED_THRESHOLD_ADDR, 32'd30);
  reg_expect(JET_SEED_THRESHOLD_ADDR, 32'd30);

  // Writes that meet the copy of an IDLE boundary are in or out of it as a whole
  for (int step = 0; step < 4; step++) begin
    wait_for_bcn(timing.orbit_length - 1);
    wait_cycles(4 * step);
    case (step)
      0: reg_write(JET_SEED_THRESHOLD_ADDR, 32'd300);
      1: reg_write(JET_SEED_THRESHOLD_ADDR, 32'd25);
      2: reg_write(TRIG_BASE + 20'h8, 32'hFFF_F800);
      default: reg_write(CAL_BASE + REG_ADDR_W'(8 * (NUM_TOWERS / 2)), 32'(20) << CAL_GAIN_LSB);
    endcase
  end
  wait_boundary();
  wait_crossings(20);
endtask

task automatic wait_for_bcn(int bcn_value);
  int waited;
  waited = 0;
  while (timing.bcn != bcn_value) begin
    @(posedge clk_i);
    waited++;
    if (waited > CROSSING_CYCLES * (timing.orbit_length + 2)) begin
      fail($sformatf("BCN %0d never came", bcn_value));
      return;
    end
  end
endtask

// ----------------------------------------------------------------------------
// Crossing strobe and orbit marker flywheels
// ----------------------------------------------------------------------------
task automatic expect_timing_errors();
  reg_expect(STROBE_ERRORS_ADDR, 32'(timing.strobe_errors));
  reg_expect(ORBIT_ERRORS_ADDR, 32'(timing.orbit_errors));
endtask

task automatic test_ctrl_flywheel();
  longint moves;
  for (int lane = 0; lane < NUM_LANES; lane++) phy.skew[lane] = $urandom_range(8, 0);
  reg_write(STROBE_CONFIRM_ADDR, 32'd3);
  timing.strobe_confirm = 3;
  start_crossings(64);
  start_run();
  timing.strobe_errors      = 0;
  timing.orbit_errors       = 0;
  ro.ready_percent          = 60;
  timing.accept_denominator = 12;
  timing.accepts_on         = 1;

  // One glitch of each, then STROBE_CONFIRM - 1 strobes at one new phase
  wait_crossings(10);
  timing.strobe_glitch_phase = 5;
  wait_crossings(10);
  timing.orbit_glitch_bcn = 20;
  wait_crossings(70);
  timing.strobe_glitch_phase = 3;
  timing.strobe_glitch_count = 2;
  wait_crossings(10);
  timing.accepts_on = 0;
  drain_readout();
  expect_timing_errors();
  if (timing.phase_moves != 0) fail("testbench moved the crossing phase on a glitch");
  reg_expect(STATUS_ADDR, 32'hC, 32'hC);

  // Real phase change, confirmed by the third delayed strobe
  gt.disarm();
  moves = timing.phase_moves;
  timing.phase_delay_request = 4;
  for (int waited = 0; waited < 20 && timing.phase_moves == moves; waited++) wait_crossings(1);
  if (timing.phase_moves == moves) fail("crossing phase never moved in the testbench");
  wait_crossings(12);
  gt.arm();
  wait_crossings(30);
  expect_timing_errors();
  reg_expect(STATUS_ADDR, 32'hC, 32'hC);

  // Real orbit-marker move, confirmed by the third early marker
  gt.disarm();
  moves = timing.marker_moves;
  timing.marker_lead_request = 5;
  for (int waited = 0; waited < 5 * 64 && timing.marker_moves == moves; waited++) begin
    wait_crossings(1);
  end
  if (timing.marker_moves == moves) fail("orbit marker never moved in the testbench");
  wait_crossings(12);
  gt.arm();
  timing.accepts_on = 1;
  wait_crossings(60);
  timing.accepts_on = 0;
  drain_readout();
  expect_timing_errors();
  check_readout_counters(0);
  stop_run();
endtask

// ----------------------------------------------------------------------------
// Spy helpers
// ----------------------------------------------------------------------------
function automatic void forget_spy_windows();
  logic [REG_ADDR_W-1:0] addresses[$];
  foreach (regs.shadow[addr]) begin
    if (addr >= IN_SPY_BASE && addr <= OUT_SPY_END) addresses.push_back(addr);
  end
  foreach (addresses[i]) regs.shadow.delete(addresses[i]);
endfunction

task automatic wait_spy_stopped(bit in_spy, bit out_spy, int limit_crossings);
  logic [31:0] status;
  int          waited;
  waited = 0;
  forever begin
    reg_read(SPY_STATUS_ADDR, status);
    if (!(in_spy && status[0]) && !(out_spy && status[8])) break;
    if (waited >= limit_crossings) begin
      fail($sformatf("spy still armed after %0d crossings, SPY_STATUS %08x", waited, status));
      return;
    end
    wait_crossings(1);
    waited++;
  end
  if (in_spy && !status[1])
    fail($sformatf("input spy stopped untriggered, SPY_STATUS %08x", status));
  if (out_spy && !status[9])
    fail($sformatf("output spy stopped untriggered, SPY_STATUS %08x", status));
  if (in_spy) regs.spy_in_armed = 0;
  if (out_spy) regs.spy_out_armed = 0;
  forget_spy_windows();
endtask

// Lane 0 high halves only, unless full
task automatic read_in_spy(bit full);
  logic [31:0] data;
  for (int row = 0; row < IN_SPY_ENTRIES * WORDS_PER_FRAME; row++) begin
    for (int word = 0; word < IN_SPY_WORDS; word++) begin
      if (!full && word != 1) continue;
      reg_read(IN_SPY_BASE + IN_SPY_STRIDE * REG_ADDR_W'(row) + REG_ADDR_W'(4 * word), data);
      in_spy_image[row][word] = data;
    end
  end
endtask

// Lane 0 word 0 only, unless full
task automatic read_out_spy(bit full);
  logic [31:0] data;
  for (int row = 0; row < OUT_SPY_ENTRIES * WORDS_PER_FRAME; row++) begin
    if (!full && row % WORDS_PER_FRAME != 0) continue;
    for (int word = 0; word < OUT_SPY_WORDS; word++) begin
      if (!full && word > 1) continue;
      reg_read(OUT_SPY_BASE + OUT_SPY_STRIDE * REG_ADDR_W'(row) + REG_ADDR_W'(4 * word), data);
    end
  end
endtask

task automatic arm_spies(logic [31:0] in_config, logic [31:0] out_config);
  reg_write(IN_SPY_CONFIG_ADDR, in_config);
  reg_write(OUT_SPY_CONFIG_ADDR, out_config);
  reg_write(SPY_CONTROL_ADDR, (32'(1) << SPY_IN_ARM_BIT) | (32'(1) << SPY_OUT_ARM_BIT));
  reg_expect(SPY_STATUS_ADDR, 32'h0000_0101, 32'h0000_0109);
endtask

// Accesses that the spy rules refuse while both spies are armed
task automatic spy_conflicts_armed();
  logic [31:0] data;
  reg_read(IN_SPY_BASE + 20'h4, data);
  reg_write(IN_SPY_BASE + IN_SPY_STRIDE, 32'h1);
  reg_read(OUT_SPY_BASE + OUT_SPY_STRIDE * 20'd5, data);
  reg_write(OUT_SPY_BASE, 32'h1);
  reg_write(PLAYBACK_ADDR, 32'h1);
  reg_expect(PLAYBACK_ADDR, 32'h0);
endtask

// ----------------------------------------------------------------------------
// Spy capture, one trigger source at a time
// ----------------------------------------------------------------------------
// Each capture reads a share of the input spy lanes, all of them over the four.
task automatic test_spy();
  logic [31:0] trigger_bcn;
  phy.random_skews();
  write_thresholds();
  write_trig(0);
  write_calibration(24);
  reg_write(L1_LATENCY_ADDR, 32'd40);
  start_crossings(64);
  start_run();
  ro.ready_percent = 80;

  // Command trigger on both spies, whole windows read back
  arm_spies(32'h0000_0050, 32'h0000_0070);
  spy_conflicts_armed();
  wait_crossings(40);
  reg_write(SPY_CONTROL_ADDR, (32'(1) << SPY_IN_TRIGGER_BIT) | (32'(1) << SPY_OUT_TRIGGER_BIT));
  wait_spy_stopped(1, 1, 60);
  read_in_spy_share(4);
  read_out_spy(1);
  reg_write(OUT_SPY_BASE + 20'h24, 32'hA5A5_0F0F);
  reg_read(OUT_SPY_BASE + 20'h24, trigger_bcn);
  reg_write(OUT_SPY_BASE + 20'h24, 32'h1234_5678, 4'b0101);
  reg_read(OUT_SPY_BASE + 20'h24, trigger_bcn);

  // Accept trigger, with IN_POST 4 to keep the accepted crossing
  arm_spies(32'h0000_0041, 32'h0000_0031);
  wait_crossings(40);
  timing.accept_request = 1;
  wait_spy_stopped(1, 1, 60);
  read_in_spy_share(4);
  read_out_spy(0);
  drain_readout();

  // Lane-failure trigger from one CRC error
  arm_spies(32'h0000_0062, 32'h0000_0082);
  wait_crossings(40);
  phy.crc_faults[NUM_LANES/2] = 1;
  wait_spy_stopped(1, 1, 60);
  read_in_spy_share(4);
  read_out_spy(0);

  // BCN trigger, a crossing number well ahead
  trigger_bcn = 32'((timing.data_bcn + 50) % timing.orbit_length);
  arm_spies((trigger_bcn << 16) | 32'h0000_0034, (trigger_bcn << 16) | 32'h0000_00A4);
  wait_spy_stopped(1, 1, 120);
  read_in_spy_share(4);
  read_out_spy(0);

  // Trigger commands to stopped spies change nothing
  reg_write(SPY_CONTROL_ADDR, (32'(1) << SPY_IN_TRIGGER_BIT) | (32'(1) << SPY_OUT_TRIGGER_BIT));
  reg_expect(SPY_STATUS_ADDR, 32'h0000_0202, 32'h0000_030B);
  stop_run();
endtask

// ----------------------------------------------------------------------------
// Playback of captured frames
// ----------------------------------------------------------------------------
function automatic logic [7:0] entry_tag(int entry);
  return {
    in_spy_image[WORDS_PER_FRAME*entry+3][1][31:28], in_spy_image[WORDS_PER_FRAME*entry+4][1][31:28]
  };
endfunction

// Output frame of the captured crossing whose crossing number is tag
function automatic int captured_frame(logic [7:0] tag, longint before_cycle);
  for (int i = gt.recent.size() - 1; i >= 0; i--) begin
    if (gt.recent[i].cycle < before_cycle && gt.recent[i].data_bcn[7:0] == tag) return i;
  end
  return -1;
endfunction

function automatic bit same_payload(out_frame_t a, out_frame_t b);
  for (int lane = 0; lane < NUM_OUT_LANES; lane++) begin
    for (int word = 1; word < WORDS_PER_FRAME - 1; word++) begin
      if (a.words[WORDS_PER_FRAME*lane+word] !== b.words[WORDS_PER_FRAME*lane+word]) return 0;
    end
  end
  return a.words[0][5:4] === b.words[0][5:4];
endfunction

task automatic test_playback();
  out_frame_t expected        [IN_SPY_ENTRIES];
  int         index;
  int         matched;
  int         offset;
  int         best;
  longint     captured_before;
  longint     playback_from;

  phy.random_skews();
  write_thresholds();
  write_trig(0);
  write_calibration(24);
  start_crossings(64);
  start_run();

  // Capture 16 crossings, crossing numbers first
  reg_write(IN_SPY_CONFIG_ADDR, 32'h0000_0080);
  reg_write(SPY_CONTROL_ADDR, 32'(1) << SPY_IN_ARM_BIT);
  wait_crossings(20);
  reg_write(SPY_CONTROL_ADDR, 32'(1) << SPY_IN_TRIGGER_BIT);
  wait_spy_stopped(1, 0, 40);
  captured_before = cycle + 100;
  wait_crossings(12);
  read_in_spy(0);

  // Output frames of the captured crossings, found by their crossing numbers
  for (int entry = 0; entry < IN_SPY_ENTRIES; entry++) begin
    index = captured_frame(entry_tag(entry), captured_before);
    if (index < 0) begin
      fail($sformatf(
           "input spy entry %0d: no output frame with crossing number %02x", entry, entry_tag(entry)
           ));
      return;
    end
    expected[entry] = gt.recent[index];
    if (expected[entry].words[0][5]) note($sformatf("captured entry %0d has a failed lane", entry));
  end
  read_in_spy(1);

  // Silence the links, then play
  gt.disarm();
  for (int lane = 0; lane < NUM_LANES; lane++) phy.loss_frames[lane] = 1 << 20;
  wait_crossings(12);
  reg_write(PLAYBACK_ADDR, 32'h1);
  spy_playback_conflicts();
  playback_from = cycle;
  wait_crossings(5 * IN_SPY_ENTRIES);

  // The last 32 frames must repeat the captured outputs in entry order
  best   = 0;
  offset = -1;
  for (int start = 0; start < IN_SPY_ENTRIES; start++) begin
    matched = 0;
    for (int back = 0; back < 2 * IN_SPY_ENTRIES; back++) begin
      index = gt.recent.size() - 2 * IN_SPY_ENTRIES + back;
      if (same_payload(gt.recent[index], expected[(start+back)%IN_SPY_ENTRIES])) matched++;
    end
    if (matched > best) begin
      best   = matched;
      offset = start;
    end
  end
  note($sformatf(
       "playback: %0d of %0d frames repeat the captured outputs (entry offset %0d)",
       best,
       2 * IN_SPY_ENTRIES,
       offset
       ));
  if (best != 2 * IN_SPY_ENTRIES) begin
    fail($sformatf("playback reproduced %0d of %0d captured output frames", best, 2 * IN_SPY_ENTRIES
         ));
  end
  if (gt.recent[gt.recent.size()-1].cycle < playback_from) fail("no output frame during playback");

  // Playback off, links back
  reg_write(PLAYBACK_ADDR, 32'h0);
  reg_expect(SPY_STATUS_ADDR, 32'h0, 32'h8);
  for (int lane = 0; lane < NUM_LANES; lane++) phy.loss_frames[lane] = 0;
  wait_crossings(30);
  check_lanes_locked();
  gt.arm();
  wait_crossings(20);
  stop_run();
endtask

// Accesses that playback refuses
task automatic spy_playback_conflicts();
  logic [31:0] data;
  reg_expect(SPY_STATUS_ADDR, 32'h8, 32'h8);
  reg_write(SPY_CONTROL_ADDR, 32'(1) << SPY_IN_ARM_BIT);
  reg_read(IN_SPY_BASE + IN_SPY_STRIDE * 20'd3, data);
  reg_write(IN_SPY_BASE, 32'h0);
  reg_read(OUT_SPY_BASE + 20'h4, data);
  reg_expect(SPY_STATUS_ADDR, 32'h8, 32'h9);
endtask

// ----------------------------------------------------------------------------
// Core reset with both spies armed and events queued
// ----------------------------------------------------------------------------
task automatic core_reset_assert();
  @(negedge clk_i);
  core_reset_request = 1;
  timing.restart();
  @(posedge clk_i);
  core_in_reset = 1;
endtask

task automatic core_reset_release();
  @(negedge clk_i);
  core_reset_request = 0;
  @(posedge clk_i);
  core_in_reset = 0;
endtask

task automatic test_ctrl_resets();
  logic [31:0] data;
  bit          err;
  phy.random_skews();
  reg_write(L1_LATENCY_ADDR, 32'd40);
  reg_write(READOUT_WINDOW_ADDR, 32'h2);
  start_crossings(64);
  start_run();
  ro.ready_percent          = 20;
  timing.accept_denominator = 5;
  timing.accepts_on         = 1;
  reg_write(IN_SPY_CONFIG_ADDR, 32'h0000_00F0);
  reg_write(OUT_SPY_CONFIG_ADDR, 32'h0000_01F0);
  reg_write(SPY_CONTROL_ADDR, (32'(1) << SPY_IN_ARM_BIT) | (32'(1) << SPY_OUT_ARM_BIT));
  wait_crossings(40);
  if (ro.events == 0 || timing.expected.size() == 0) fail("no event queued before the core reset");

  // Core reset in the access phase of a write
  gt.disarm();
  timing.accepts_on = 0;
  fork
    reg_access(1, OUT_SPY_CONFIG_ADDR, 32'h0000_0011, 4'hF, data, err, 1);
    begin
      wait_cycles(6);
      core_reset_assert();
    end
  join
  timing.expected.delete();
  regs.reset_core();
  timing.orbit_length   = ORBIT_LENGTH_RESET;
  timing.strobe_confirm = STROBE_CONFIRM_RESET;
  ro.ready_percent      = 100;

  // Accesses while the core is in reset change nothing
  reg_write(L1_LATENCY_ADDR, 32'd60);
  reg_write(SPY_CONTROL_ADDR, 32'(1) << SPY_IN_TRIGGER_BIT);
  reg_read(SPY_STATUS_ADDR, data);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT);
  wait_cycles(30);

  // A write in the first cycle after the release, then every state is back at reset
  core_reset_release();
  reg_write(L1_LATENCY_ADDR, 32'd48);
  reg_expect(L1_LATENCY_ADDR, 32'd48);
  reg_expect(STATUS_ADDR, 32'h0);
  reg_expect(SPY_STATUS_ADDR, 32'h0);
  reg_expect(PLAYBACK_ADDR, 32'h0);
  reg_expect(OUT_SPY_CONFIG_ADDR, 32'h0);
  reg_expect(IN_SPY_CONFIG_ADDR, 32'h0);
  reg_expect(RO_STATUS_ADDR, 32'(DERAND_SLOTS));
  reg_expect(RO_EVENTS_ADDR, 32'h0);
  reg_expect(EVENT_COUNT_ADDR, 32'h0);
  reg_expect(ORBIT_COUNT_ADDR, 32'h0);
  reg_expect(BCN_ADDR, 32'h0);

  // The output spy window is free again, the next run is whole
  reg_write(OUT_SPY_BASE + 20'h8, 32'h0BAD_F00D);
  reg_expect(OUT_SPY_BASE + 20'h8, 32'h0BAD_F00D);
  reg_write(READOUT_WINDOW_ADDR, 32'h1);
  start_crossings(64);
  start_run();
  check_lanes_locked();
  ro.ready_percent  = 50;
  timing.accepts_on = 1;
  wait_crossings(100);
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);
  stop_run();
endtask

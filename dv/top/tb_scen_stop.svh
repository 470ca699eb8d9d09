// ============================================================================
// tb_scen_stop.svh : STOP written across an orbit boundary
// ============================================================================

// verilog_format: off
localparam int STOP_ORBIT        = 16;
localparam int STOP_FIRST_OFFSET = -16;
localparam int STOP_LAST_OFFSET  = 2;
localparam int STOP_LEAD_STALLED = 24;
localparam int STOP_LEAD_READY   = 10;
localparam int STOP_AFTER        = 3;
localparam int STOP_DRAIN_READS  = 200;
// verilog_format: on

// Outcomes seen, per sink mode: STOP before the boundary, STOP after it
int stop_before[2];
int stop_after[2];

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit stop_test_cycles(string name, output longint cycles);
  case (name)
    "stop_boundary": cycles = 150000;
    default: begin
      cycles = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

task automatic run_stop_test(string name, output bit found);
  found = 1;
  case (name)
    "stop_boundary": test_stop_boundary();
    default:         found = 0;
  endcase
endtask

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Derandomizer empty, read from RO_STATUS
task automatic stop_wait_empty();
  logic [31:0] value;
  for (int read = 0; read < STOP_DRAIN_READS; read++) begin
    reg_read(RO_STATUS_ADDR, value);
    if (value[4:0] == 5'(DERAND_SLOTS)) return;
    wait_crossings(1);
  end
  fail($sformatf("derandomizer not empty after %0d reads", STOP_DRAIN_READS));
endtask

// First crossing with BCN 0 at least `ahead` crossings after the next one
function automatic longint stop_next_boundary(int ahead);
  longint index;
  index = timing.crossings - 1 + (timing.orbit_length - timing.bcn);
  while (index < timing.crossings + ahead) index += timing.orbit_length;
  return index;
endfunction

// ----------------------------------------------------------------------------
// One STOP
// ----------------------------------------------------------------------------
// Accepts come at phase 0 of every crossing from `lead` crossings before the
// boundary crossing to STOP_AFTER after it. The STOP is set up `offset` cycles
// from the phase-0 cycle of the boundary crossing. Which cycle it reaches the
// core in is not known here, so the accepts of the crossings from the setup on
// are resolved from EVENT_COUNT: the design takes a leading part of them. That
// part and the run state must then agree: IDLE if the STOP came before the
// boundary (the boundary accept not counted), STOPPING if after it (counted).
task automatic stop_trial(int offset, bit stalled);
  longint      boundary;
  longint      boundary_cycle;
  longint      setup;
  longint      ready;
  longint      numbered_at_clear;
  longint      base;
  longint      numbered;
  longint      lost;
  int          lead;
  int          window;
  int          in_window;
  int          boundary_position;
  int          taken;
  bit          expect_idle;
  string       sink;
  string       outcome;
  logic [31:0] rdata;
  logic [31:0] state;
  logic [31:0] events;
  bit          err;

  lead = stalled ? STOP_LEAD_STALLED : STOP_LEAD_READY;
  sink = "ready";
  if (stalled) sink = "stalled";

  // START two crossings after a boundary, clear of it
  wait_boundary();
  start_run();
  numbered_at_clear = timing.event_count;
  ro.stall          = stalled;
  ro.ready_percent  = 100;
  boundary          = stop_next_boundary(lead + 2);
  for (longint k = boundary - lead; k <= boundary + STOP_AFTER; k++) timing.accept_plan[k] = 1;

  // Setup cycle from the phase-0 cycle of the crossing two before the boundary
  wait_crossing_index(boundary - 2);
  if (timing.bcn != timing.orbit_length - 2) fail("STOP trial lost its boundary crossing");
  boundary_cycle = timing.hist_cycle[timing.seq] + 2 * CROSSING_CYCLES;
  @(negedge clk_i);
  if (cycle > boundary_cycle + offset) fail($sformatf("offset %0d: setup cycle already passed", offset));
  while (cycle < boundary_cycle + offset) @(negedge clk_i);
  reg_access(1, CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT, 4'hF, rdata, err);
  setup = apb.setup_cycle;
  ready = cycle_at($time);

  // Accepts the testbench took from the setup on, newest last
  window            = 0;
  boundary_position = -1;
  for (int i = timing.expected.size() - 1; i >= 0 && timing.expected[i].cycle >= setup; i--)
    window++;
  for (int i = 0; i < window; i++) begin
    if (timing.expected[timing.expected.size()-window+i].cycle == boundary_cycle)
      boundary_position = i;
  end

  // Run state and event count once the boundary has passed
  while (cycle < boundary_cycle + 2 * CROSSING_CYCLES) @(negedge clk_i);
  reg_read(STATUS_ADDR, state);
  reg_read(EVENT_COUNT_ADDR, events);
  base  = timing.event_count - window;
  taken = int'(longint'(events) - base);
  in_window = 0;
  for (int i = 0; i < window; i++) begin
    if (timing.expected[timing.expected.size()-window+i].cycle <= ready) in_window++;
  end
  if (taken < 0 || taken > in_window) begin
    fail($sformatf("offset %0d: EVENT_COUNT %0d, expected %0d to %0d", offset, events, base,
                   base + in_window));
    taken = (taken < 0) ? 0 : in_window;
  end

  // A STOP set up after the boundary's phase 0 comes after it, one whose
  // transfer ends before it comes before it
  if (boundary_cycle < setup) expect_idle = 0;
  else if (boundary_position < 0) expect_idle = 1;
  else expect_idle = taken <= boundary_position;
  note($sformatf(
       "offset %0d, sink %s: STOP set up in %0d, PREADY %0d, boundary %0d, %0d of %0d accepts from the setup counted, run state %0d",
       offset, sink, setup, ready, boundary_cycle, taken, window, state[1:0]));
  outcome = "not taken in RUNNING by the testbench";
  if (boundary_position >= 0 && taken > boundary_position) outcome = "counted";
  else if (boundary_position >= 0) outcome = "not counted";
  if (state[1:0] != (expect_idle ? 2'(RUN_IDLE) : 2'(RUN_STOPPING))) begin
    fail($sformatf("offset %0d, sink %s: run state %0d with EVENT_COUNT %0d (boundary accept %s), expected %0d",
                   offset, sink, state[1:0], events, outcome,
                   expect_idle ? RUN_IDLE : RUN_STOPPING));
  end
  if (expect_idle) stop_before[stalled]++;
  else stop_after[stalled]++;

  // The testbench drops the accepts that came after the STOP
  for (int i = taken; i < window; i++) begin
    void'(timing.expected.pop_back());
    timing.event_count = (timing.event_count - 1) & 64'hFFFF_FFFF;
    timing.accepts_sent--;
  end
  if (state[1:0] == 2'(RUN_IDLE)) timing.state = RUN_IDLE;
  reg_expect(EVENT_COUNT_ADDR, 32'(timing.event_count));

  // With the sink stalled from an empty derandomizer, all but 16 are dropped
  numbered = (timing.event_count - numbered_at_clear) & 64'hFFFF_FFFF;
  if (stalled) begin
    lost = numbered > DERAND_SLOTS ? numbered - DERAND_SLOTS : 0;
    reg_expect(RO_LOST_ADDR, 32'(lost));
  end
  ro.stall = 0;
  stop_wait_empty();
  reg_expect(RO_LOST_ADDR, 32'(numbered - (ro.events - events_at_clear)));
  reg_expect(RO_EVENTS_ADDR, 32'(ro.events - events_at_clear));

  // IDLE before the next START
  if (timing.state != RUN_IDLE) begin
    wait_boundary();
    wait_crossings(2);
  end
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
endtask

task automatic test_stop_boundary();
  apb.log_setup = 1;
  phy.random_skews();
  write_thresholds();
  reg_write(L1_LATENCY_ADDR, L1_LATENCY_MIN);
  start_crossings(STOP_ORBIT);
  for (int stalled = 1; stalled >= 0; stalled--) begin
    for (int offset = STOP_FIRST_OFFSET; offset <= STOP_LAST_OFFSET; offset++)
      stop_trial(offset, stalled[0]);
  end

  // The sweep must cross the boundary cycle in both sink modes
  for (int stalled = 0; stalled < 2; stalled++) begin
    note($sformatf("sink %0s: %0d STOPs before the boundary, %0d after it",
                   stalled ? "stalled" : "ready", stop_before[stalled], stop_after[stalled]));
    if (stop_before[stalled] == 0 || stop_after[stalled] == 0)
      fail($sformatf("sink %0s: the STOP sweep did not cross the boundary",
                     stalled ? "stalled" : "ready"));
  end
endtask

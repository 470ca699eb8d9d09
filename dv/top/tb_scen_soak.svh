// ============================================================================
// tb_scen_soak.svh : long readout runs at the accept rules' limits
// ============================================================================

// ----------------------------------------------------------------------------
// Derandomizer occupancy seen by the testbench
// ----------------------------------------------------------------------------
// A slot counts as held from three cycles after the phase-0 cycle of its
// accept up to the cycle of the last word of its event, which is when
// RO_STATUS shows it. The count of cycle k is settled two cycles later,
// because the watcher and the sink sample the same clock edge in either order.
localparam int SOAK_HISTORY = 4096;
localparam int SOAK_TAKEN_SHOWN = 3;
localparam int SOAK_SETTLE = 2;

int     soak_held           [SOAK_HISTORY];
longint soak_accept_cycles  [$];
longint soak_end_cycles     [$];
longint soak_sent           [$];
int     soak_accepts_shown;
int     soak_ends_shown;
longint soak_settled = -1;
longint soak_peak;
longint soak_ready_cycles;
longint soak_cycles;
longint soak_status_reads;
longint soak_status_peak;
bit     soak_watching;

task automatic soak_watch();
  longint settled;
  int     held;
  while (soak_watching) begin
    @(posedge clk_i);
    if (timing.accepts_sent > soak_accept_cycles.size()) begin
      soak_accept_cycles.push_back(timing.expected[$].cycle);
      soak_sent.push_back(timing.accept_history[$]);
    end
    if (ro.events > soak_end_cycles.size()) soak_end_cycles.push_back(ro.last_end);

    settled = cycle - SOAK_SETTLE;
    while (soak_accepts_shown < soak_accept_cycles.size() &&
           soak_accept_cycles[soak_accepts_shown] + SOAK_TAKEN_SHOWN <= settled) begin
      soak_accepts_shown++;
    end
    while (soak_ends_shown < soak_end_cycles.size() &&
           soak_end_cycles[soak_ends_shown] < settled) begin
      soak_ends_shown++;
    end
    held = soak_accepts_shown - soak_ends_shown;
    for (longint c = soak_settled + 1; c <= settled; c++) soak_held[c%SOAK_HISTORY] = held;
    if (settled > soak_settled) soak_settled = settled;
    if (held > soak_peak) soak_peak = held;
    if (ro.tready) soak_ready_cycles++;
    soak_cycles++;
  end
endtask

// The register is sampled somewhere in the APB transfer, so the value read
// must be one that the count took between the call and the return.
task automatic soak_read_status();
  logic   [31:0] value;
  longint        first;
  longint        last;
  int            held;
  bit            seen;
  first = cycle;
  reg_read(RO_STATUS_ADDR, value);
  last = cycle;
  wait_cycles(SOAK_SETTLE + 2);
  if (last - first >= SOAK_HISTORY || soak_settled < last) begin
    fail($sformatf("RO_STATUS read took %0d cycles", last - first));
    return;
  end
  held = DERAND_SLOTS - int'(value[4:0]);
  seen = 0;
  for (longint c = first; c <= last; c++) begin
    if (soak_held[c%SOAK_HISTORY] == held) seen = 1;
  end
  soak_status_reads++;
  if (held > soak_status_peak) soak_status_peak = held;
  if (value[31:6] != '0 || !seen) begin
    fail($sformatf(
         "RO_STATUS %08x read in cycles %0d to %0d: %0d slots held, not a count of the testbench",
         value, first, last, held));
  end
  if (value[5] != (int'(value[4:0]) < BUSY_FREE_SLOTS))
    fail($sformatf("RO_STATUS %08x: busy bit against %0d free slots", value, value[4:0]));
endtask

// ----------------------------------------------------------------------------
// Accept rules of the requirement, checked on the accepts sent
// ----------------------------------------------------------------------------
function automatic int soak_densest();
  int most;
  int first;
  most  = 0;
  first = 0;
  for (int i = 0; i < soak_sent.size(); i++) begin
    while (soak_sent[i] - soak_sent[first] >= timing.accept_window) first++;
    if (i - first + 1 > most) most = i - first + 1;
  end
  return most;
endfunction

// ----------------------------------------------------------------------------
// Scenario: random accepts at one in 40, or eight back to back every 128
// ----------------------------------------------------------------------------
task automatic test_soak(bit dense, int crossings);
  longint start;
  longint accepts;
  int     reads;
  int     densest;

  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  reg_write(L1_LATENCY_ADDR, dense ? L1_LATENCY_MAX : L1_LATENCY_MIN);
  write_trig(0);
  phy.random_skews();
  start_crossings(256);
  start_run();

  ro.ready_percent          = 50;
  timing.accept_denominator = dense ? 1 : 40;
  timing.accept_window      = 128;
  timing.accept_limit       = 8;
  soak_watching             = 1;
  fork
    soak_watch();
  join_none
  timing.accepts_on = 1;
  start             = timing.crossings;
  reads             = 0;

  // Poll RO_STATUS throughout, RO_LOST now and then
  while (timing.crossings - start < crossings) begin
    soak_read_status();
    reads++;
    if (reads % 256 == 0) reg_expect(RO_LOST_ADDR, 32'd0);
    wait_cycles($urandom_range(40, 0));
  end
  timing.accepts_on = 0;
  accepts           = timing.accepts_sent;
  drain_readout();
  soak_watching = 0;

  // The timing model keeps only the last window of accepts, so the watcher
  // records every accept for the rule check.
  if (soak_sent.size() != accepts)
    fail($sformatf("%0d accepts sent, %0d recorded for the rule check", accepts, soak_sent.size()));
  densest = soak_densest();
  if (densest > timing.accept_limit)
    fail($sformatf("%0d accepts in one window of %0d crossings", densest, timing.accept_window));
  if (dense && accepts < 8 * (crossings / 128))
    fail($sformatf("%0d accepts in %0d crossings at the densest pattern", accepts, crossings));
  if (!dense && (accepts * 40 < crossings * 9 / 10 || accepts * 40 > crossings * 11 / 10))
    fail($sformatf("%0d accepts in %0d crossings, not one in 40", accepts, crossings));

  if (ro.busy_cycles != 0) fail($sformatf("busy_o high for %0d cycles", ro.busy_cycles));
  if (ro.events != accepts) fail($sformatf("%0d events for %0d accepts", ro.events, accepts));
  note($sformatf(
       "soak: %0d crossings, %0d accepts, densest %0d in %0d, %0d events, %0d words",
       crossings,
       accepts,
       densest,
       timing.accept_window,
       ro.events,
       ro.words_taken
       ));
  note($sformatf(
       "soak: peak occupancy %0d (testbench count), %0d (RO_STATUS, %0d reads), busy %0d cycles",
       soak_peak,
       soak_status_peak,
       soak_status_reads,
       ro.busy_cycles
       ));
  note($sformatf(
       "soak: sink ready in %0d of %0d cycles", soak_ready_cycles, soak_cycles));
  check_readout_counters(0);
  stop_run();
endtask

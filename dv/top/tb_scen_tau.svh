// ============================================================================
// tb_scen_tau.svh : tau finder scenarios
// ============================================================================

// ----------------------------------------------------------------------------
// Figures of the specification
// ----------------------------------------------------------------------------
localparam int TAU_THRESHOLD_MAX = 2047;
localparam int TAU_FRACTION_MAX = 255;
localparam int TAU_TOTAL_SAT = 2046;
localparam int TAU_HOLD = 4;
localparam int TAU_ORBIT = 64;
localparam int TAU_OBJ_SAT_BIT = 25;
localparam int TAU_OBJ_VALID_BIT = 27;

typedef enum int {
  TAU_SET_PLATEAU = 1,
  TAU_SET_HALO    = 2,
  TAU_SET_SAT     = 4,
  TAU_SET_ISO     = 8,
  TAU_SET_EG_TILE = 16,
  TAU_SET_ALL     = 31
} tau_set_e;

// Settings of every case run
localparam int TAU_CASE_ISO_FRACTION = 40;
localparam int TAU_CASE_HAD_FRACTION = 255;
localparam int TAU_CASE_JET_THRESHOLD = 32'h7FFF;

// ----------------------------------------------------------------------------
// Tests of this file
// ----------------------------------------------------------------------------
function automatic bit tau_test_cycles(string name, output longint cycles);
  case (name)
    "tau_plateau_small", "tau_halo_small", "tau_sat_small", "tau_iso_small",
        "tau_eg_tile_small", "tau_full_small":
    cycles = 30000;
    "tau_cases", "tau_full": cycles = 60000;
    "tau_thresholds_small": cycles = 80000;
    "tau_registers_small": cycles = 40000;
    "tau_burst": cycles = 60000;
    default: begin
      cycles = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

task automatic run_tau_test(string name, output bit found);
  found = 1;
  case (name)
    "tau_plateau_small":          test_tau_cases(TAU_SET_PLATEAU);
    "tau_halo_small":             test_tau_cases(TAU_SET_HALO);
    "tau_sat_small":              test_tau_cases(TAU_SET_SAT);
    "tau_iso_small":              test_tau_cases(TAU_SET_ISO);
    "tau_eg_tile_small":          test_tau_cases(TAU_SET_EG_TILE);
    "tau_cases":                  test_tau_cases(TAU_SET_ALL);
    "tau_full", "tau_full_small": test_tau_full();
    "tau_thresholds_small":       test_tau_thresholds();
    "tau_registers_small":        test_tau_registers();
    "tau_burst":                  test_tau_burst();
    default:                      found = 0;
  endcase
endtask

// ----------------------------------------------------------------------------
// Patterns in core coordinates
// ----------------------------------------------------------------------------
// Row and column are counted from the first core tower, so negative values
// and values from CORE_ETA or CORE_PHI on fall in the halo.
function automatic void tau_tower(int row, int column, int em, int had);
  phy.em[HALO+row][HALO+column]  = RAW_W'(em);
  phy.had[HALO+row][HALO+column] = RAW_W'(had);
endfunction

int tau_case_fd;
int tau_params[string];

// Sat cases that need an accept, by the phase-0 cycles that carry them
longint tau_sat_first[$];
longint tau_sat_last[$];
bit tau_sat_only[$];
int tau_sat_events[$];

// Holds the pattern now in the PHY model and logs it as one case. The
// crossings whose phase-0 cycle lies from two cycles after the write to the
// cycle before the next one surely carry it.
task automatic tau_hold(string name, string rule, int crossings = TAU_HOLD, bit accept = 0);
  longint from;
  int     index;
  from  = cycle + 2;
  index = -1;

  // Registered before the accept, because its event can end after the hold
  if (accept && (rule == "sat_tau" || rule == "sat_tau_only")) begin
    index = tau_sat_first.size();
    tau_sat_first.push_back(from);
    tau_sat_last.push_back(64'h7FFF_FFFF_FFFF_FFFF);
    tau_sat_only.push_back(rule == "sat_tau_only");
    tau_sat_events.push_back(0);
  end
  if (accept) begin
    tau_records_min++;
    wait_crossings(int'(timing.active.l1_latency) + 4);
    timing.accept_request = 1;
    wait_crossings(crossings);
  end else begin
    wait_crossings(crossings);
  end
  $fwrite(tau_case_fd, "%0d %0d %s %s", from, cycle - 1, name, rule);
  foreach (tau_params[key]) $fwrite(tau_case_fd, " %s=%0d", key, tau_params[key]);
  for (int eta = 0; eta < ETA; eta++) begin
    for (int phi = 0; phi < PHI; phi++) begin
      if (phy.em[eta][phi] == 0 && phy.had[eta][phi] == 0) continue;
      $fwrite(tau_case_fd, " %0d:%0d:%0d:%0d", eta, phi, phy.em[eta][phi], phy.had[eta][phi]);
    end
  end
  $fwrite(tau_case_fd, "\n");
  corner_cases++;
  if (index >= 0) tau_sat_last[index] = cycle - 1;
endtask

// ----------------------------------------------------------------------------
// Readout words of the triggered crossing, watched at the ports
// ----------------------------------------------------------------------------
// Every event whose crossing t carries a sat case must show bit 6 of record
// word 19 in each record of its window that carries the case, and a tau word
// of E_T 0xFFFF with its sat bit among the tau words of crossing t. With the
// saturated tower in the halo no other object or sum is saturated, so word 19
// of crossing t must then hold bit 6 alone.
logic [63:0] tau_event[$];
bit tau_watching;

function automatic int tau_sat_case(longint phase0);
  foreach (tau_sat_first[k]) begin
    if (phase0 >= tau_sat_first[k] && phase0 <= tau_sat_last[k]) return k;
  end
  return -1;
endfunction

function automatic void tau_check_event();
  int          pre;
  int          post;
  int          seq_t;
  int          length;
  int          base;
  int          row;
  int          index;
  bit          found;
  logic [63:0] flags;
  logic [31:0] object;
  pre    = int'(tau_event[0][49:48]);
  post   = int'(tau_event[0][51:50]);
  seq_t  = int'(tau_event[1][40:32]);
  length = EVENT_HEADER_WORDS + REC_BASE_WORDS * (pre + post + 1) + REC_TAU_WORDS;
  if (tau_event.size() != length) begin
    fail($sformatf("tau watch: event of %0d words, %0d expected", tau_event.size(), length));
    return;
  end

  // Records oldest first, crossing t with its tau words
  base = EVENT_HEADER_WORDS;
  for (int record = 0; record <= pre + post; record++) begin
    row   = (seq_t - pre + record + SEQ_COUNT) % SEQ_COUNT;
    index = tau_sat_case(timing.hist_cycle[row]);
    flags = tau_event[base+REC_FLAG_WORD];
    if (index >= 0 && !flags[REC_FLAG_TAU_SAT_BIT]) begin
      fail($sformatf("tau watch: record of sequence %0d (sat case) has word 19 %016x", row, flags));
    end
    if (record == pre && index >= 0) begin
      found = 0;
      for (int word = 0; word < REC_TAU_WORDS; word++) begin
        for (int half = 0; half < 2; half++) begin
          object = tau_event[base+REC_BASE_WORDS+word][32*half+:32];
          if (object[TAU_OBJ_VALID_BIT] && object[TAU_OBJ_SAT_BIT] && object[15:0] == 16'hFFFF)
            found = 1;
        end
      end
      if (!found) fail($sformatf("tau watch: no saturated tau in the record of sequence %0d", row));
      if (tau_sat_only[index] && flags != 64'(1) << REC_FLAG_TAU_SAT_BIT) begin
        fail($sformatf(
             "tau watch: word 19 of sequence %0d is %016x, only bit 6 expected", row, flags));
      end
      tau_sat_events[index]++;
    end
    base += (record == pre) ? RECORD_WORDS : REC_BASE_WORDS;
  end
endfunction

task automatic tau_watch();
  tau_event.delete();
  while (tau_watching) begin
    @(negedge clk_i);
    if (!rst_ni) begin
      tau_event.delete();
      continue;
    end
    if (ro_tvalid_o === 1'b1 && ro_tready_i === 1'b1) begin
      tau_event.push_back(ro_tdata_o);
      if (ro_tlast_o === 1'b1) begin
        tau_check_event();
        tau_event.delete();
      end
    end
  end
endtask

// ----------------------------------------------------------------------------
// Run set-up shared by the case runs
// ----------------------------------------------------------------------------
task automatic tau_start(int seed_threshold, int iso_fraction, bit random_accepts);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  reg_write(L1_LATENCY_ADDR, L1_LATENCY_MIN);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'(seed_threshold));
  reg_write(TAU_ISO_FRACTION_ADDR, 32'(iso_fraction));
  start_run();
  ro.ready_percent          = 60;
  timing.accept_denominator = 12;
  timing.accepts_on         = random_accepts;
endtask

task automatic tau_stop();
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);
  stop_run();
endtask

// The watch starts before the first accept, so it never sees part of an event
task automatic tau_open_cases();
  tau_watching = 1;
  fork
    tau_watch();
  join_none
  tau_case_fd = $fopen({out_dir, "/cases.log"}, "w");
  if (tau_case_fd == 0) fail("cannot open cases.log");
endtask

task automatic tau_hold_towers();
  phy.hold_towers = 1;
  corner_clear();
endtask

// The frames of the last case leave well after its crossings
task automatic tau_close_cases();
  wait_crossings(12);
  phy.hold_towers = 0;
  $fclose(tau_case_fd);
  tau_watching = 0;
  foreach (tau_sat_events[k]) begin
    if (tau_sat_events[k] == 0)
      fail($sformatf("tau watch: no event read out crossing t of sat case %0d", k));
  end
  note($sformatf("tau: %0d directed cases", corner_cases));
endtask

// ----------------------------------------------------------------------------
// Directed cases
// ----------------------------------------------------------------------------
// Plateaus of equal totals, whose layers differ
task automatic tau_plateau_cases();
  corner_clear();
  tau_tower(1, 2, 100, 50);
  tau_tower(1, 3, 50, 100);
  tau_tower(2, 2, 150, 0);
  tau_tower(2, 3, 0, 150);
  tau_hold("tau_plateau_2x2", "one_tau");

  corner_clear();
  for (int row = 0; row < 3; row++) begin
    for (int column = 3; column < 6; column++) begin
      tau_tower(row, column, 40 * column, 300 - 40 * column);
    end
  end
  tau_hold("tau_plateau_3x3", "one_tau");

  corner_clear();
  for (int row = 0; row < 4; row++) begin
    for (int column = 0; column < 8; column++) tau_tower(row, column, 60, 0);
  end
  tau_hold("tau_plateau_core", "one_tau");
endtask

// Halo maxima beside a core tower one count lower, then ties across the edge
task automatic tau_halo_cases();
  corner_clear();
  tau_tower(-1, 2, 500, 400);
  tau_tower(0, 2, 899, 0);
  tau_hold("tau_halo_above", "no_tau");

  corner_clear();
  tau_tower(CORE_ETA, 5, 450, 450);
  tau_tower(CORE_ETA - 1, 5, 0, 899);
  tau_hold("tau_halo_below", "no_tau");

  corner_clear();
  tau_tower(1, -1, 300, 600);
  tau_tower(1, 0, 600, 299);
  tau_hold("tau_halo_left", "no_tau");

  corner_clear();
  tau_tower(2, CORE_PHI, 900, 0);
  tau_tower(2, CORE_PHI - 1, 449, 450);
  tau_hold("tau_halo_right", "no_tau");

  corner_clear();
  tau_tower(-1, -1, 450, 450);
  tau_tower(0, 0, 899, 0);
  tau_hold("tau_halo_corner", "no_tau");

  // The EM tower makes an e/gamma seed, the hadronic halo tower takes the tau
  corner_clear();
  tau_tower(-1, 4, 0, 900);
  tau_tower(0, 4, 850, 0);
  tau_hold("tau_halo_had", "no_tau");

  // Equal totals across the edge: the smaller raster index wins
  corner_clear();
  tau_tower(-1, 3, 100, 200);
  tau_tower(0, 3, 300, 0);
  tau_hold("tau_tie_above", "no_tau");

  corner_clear();
  tau_tower(CORE_ETA - 1, 6, 0, 300);
  tau_tower(CORE_ETA, 6, 300, 0);
  tau_hold("tau_tie_below", "one_tau");
endtask

// Saturated layers in the 3x3 of a seed, each read out in crossing t
task automatic tau_sat_cases();
  int hold;
  hold = 6;

  corner_clear();
  tau_tower(1, 2, 1023, 10);
  tau_hold("tau_sat_em_seed", "sat_tau", hold, 1);

  corner_clear();
  tau_tower(2, 5, 800, 600);
  tau_tower(1, 5, 0, 1023);
  tau_hold("tau_sat_had_next", "sat_tau", hold, 1);

  corner_clear();
  tau_tower(1, 1, 1023, 1023);
  tau_hold("tau_sat_both", "sat_tau", hold, 1);

  // Saturated hadronic layer in the halo. The sums cover the core only, the
  // jets are held off by their threshold and the e/gamma sat bit reads the EM
  // layer, so only the tau can set the saturation bits.
  corner_clear();
  tau_tower(0, 6, 600, 600);
  tau_tower(-1, 6, 0, 1023);
  tau_hold("tau_sat_halo", "sat_tau_only", hold, 1);
endtask

// Isolation at the edge of TAU_ISO_FRACTION (40), with the ring in the core
// and then in the halo. The ring towers sit next to a 3x3 tower that is
// larger, so none of them is a seed. Each case gets one accept of its own, so
// that the iso bit is also compared in the tau words of the readout. Random
// accepts pause meanwhile to keep the accept rules.
task automatic tau_iso_cases();
  bit random_accepts;
  random_accepts         = timing.accepts_on;
  timing.accepts_on      = 0;
  tau_params["fraction"] = TAU_CASE_ISO_FRACTION;
  corner_clear();
  tau_tower(1, 2, 400, 0);
  tau_tower(2, 2, 100, 60);
  tau_tower(3, 2, 100, 0);
  tau_tower(3, 3, 0, 75);
  tau_hold("tau_iso_equal", "iso_equal", TAU_HOLD, 1);

  tau_tower(3, 3, 0, 76);
  tau_hold("tau_iso_above", "iso_above", TAU_HOLD, 1);

  corner_clear();
  tau_tower(0, 5, 400, 0);
  tau_tower(1, 5, 60, 100);
  tau_tower(-2, 5, 0, 100);
  tau_tower(-2, 6, 75, 0);
  tau_hold("tau_iso_halo_equal", "iso_equal", TAU_HOLD, 1);

  tau_tower(-2, 6, 76, 0);
  tau_hold("tau_iso_halo_above", "iso_above", TAU_HOLD, 1);
  tau_params.delete();
  timing.accepts_on = random_accepts;
endtask

// A tau and an e/gamma seed in one 2x2 tile
task automatic tau_eg_tile_cases();
  corner_clear();
  tau_tower(1, 2, 300, 0);
  tau_hold("tau_eg_tower", "tower_shared");

  corner_clear();
  tau_tower(2, 4, 300, 0);
  tau_tower(3, 5, 100, 250);
  tau_hold("tau_eg_tile_diag", "tile_shared");

  corner_clear();
  tau_tower(1, 0, 300, 0);
  tau_tower(0, 1, 0, 320);
  tau_hold("tau_eg_tile_anti", "tile_shared");
endtask

// ----------------------------------------------------------------------------
// Scenarios
// ----------------------------------------------------------------------------
task automatic test_tau_cases(tau_set_e which);
  reg_write(EG_HAD_FRACTION_ADDR, TAU_CASE_HAD_FRACTION);
  reg_write(JET_SEED_THRESHOLD_ADDR, TAU_CASE_JET_THRESHOLD);
  write_trig(0);
  phy.random_skews();
  tau_open_cases();
  start_crossings(TAU_ORBIT);
  tau_start(TAU_SEED_THRESHOLD_RESET, TAU_CASE_ISO_FRACTION, 1);
  check_lanes_locked();
  tau_hold_towers();
  if (which & TAU_SET_PLATEAU) tau_plateau_cases();
  if (which & TAU_SET_HALO) tau_halo_cases();
  if (which & TAU_SET_ISO) tau_iso_cases();
  if (which & TAU_SET_EG_TILE) tau_eg_tile_cases();
  if (which & TAU_SET_SAT) begin
    timing.accepts_on = 0;
    tau_sat_cases();
  end
  corner_clear();
  wait_crossings(2);
  timing.accepts_on = 0;
  drain_readout();
  tau_close_cases();
  tau_stop();
endtask

// Every tile seeded: seeds of 20 to 60 on the even core positions, the other
// core towers below 20, so each 2x2 tile holds exactly one seed
task automatic tau_fill_tiles();
  int total;
  corner_clear();
  for (int row = 0; row < CORE_ETA; row++) begin
    for (int column = 0; column < CORE_PHI; column++) begin
      if (row % 2 == 0 && column % 2 == 0) total = $urandom_range(60, 20);
      else total = $urandom_range(19, 0);
      if ($urandom_range(1, 0) == 0) tau_tower(row, column, total, 0);
      else tau_tower(row, column, total / 2, total - total / 2);
    end
  end
endtask

task automatic test_tau_full();
  string rule;
  rule = (NUM_EG_TILES > NUM_OBJECTS) ? "tau_full" : "every_tile";
  write_trig(0);
  phy.random_skews();
  tau_open_cases();
  start_crossings(TAU_ORBIT);
  tau_start(TAU_SEED_THRESHOLD_RESET, TAU_ISO_FRACTION_RESET, 1);
  tau_hold_towers();
  for (int step = 0; step < 4; step++) begin
    tau_fill_tiles();
    tau_hold($sformatf("tau_tiles_%0d", step), rule);
  end
  corner_clear();
  wait_crossings(2);
  tau_close_cases();
  tau_stop();
endtask

// Thresholds at both ends, each set in IDLE and copied by the run start
task automatic test_tau_thresholds();
  write_trig(0);
  phy.random_skews();
  tau_open_cases();
  start_crossings(TAU_ORBIT);
  tau_hold_towers();

  // Seed threshold 0: a total of 1 seeds
  tau_start(0, TAU_ISO_FRACTION_RESET, 1);
  corner_clear();
  tau_tower(1, 3, 1, 0);
  tau_hold("tau_threshold_0_em", "one_tau");
  corner_clear();
  tau_tower(2, 5, 0, 1);
  tau_hold("tau_threshold_0_had", "one_tau");
  tau_stop();

  // Seed threshold 2047: no total reaches it
  tau_start(TAU_THRESHOLD_MAX, TAU_ISO_FRACTION_RESET, 1);
  corner_clear();
  tau_tower(1, 2, 1023, 1023);
  tau_tower(2, 6, 1000, 1000);
  tau_hold("tau_threshold_max", "no_tau");
  tau_stop();

  // Seed threshold 2046: only a tower with both layers saturated
  tau_start(TAU_TOTAL_SAT, TAU_ISO_FRACTION_RESET, 1);
  corner_clear();
  tau_tower(1, 2, 1023, 1023);
  tau_hold("tau_threshold_sat_seed", "sat_tau");
  corner_clear();
  tau_tower(1, 2, 1023, 1022);
  tau_hold("tau_threshold_sat_short", "no_tau");
  tau_stop();

  // Isolation fraction 0: isolated only with an empty ring
  tau_start(TAU_SEED_THRESHOLD_RESET, 0, 1);
  tau_params["fraction"] = 0;
  corner_clear();
  tau_tower(1, 2, 200, 0);
  tau_hold("tau_fraction_0_empty", "iso_equal");
  tau_tower(3, 2, 1, 0);
  tau_hold("tau_fraction_0_ring", "iso_above");
  tau_params.delete();
  tau_stop();

  // Isolation fraction 255 with 128 * ring = 255 * cluster, ring towers below
  // the seed threshold of 100
  tau_start(100, TAU_FRACTION_MAX, 1);
  tau_params["fraction"] = TAU_FRACTION_MAX;
  corner_clear();
  tau_tower(1, 2, 128, 0);
  tau_tower(3, 1, 85, 0);
  tau_tower(3, 2, 0, 85);
  tau_tower(3, 3, 40, 45);
  tau_hold("tau_fraction_max_equal", "iso_equal");
  tau_tower(3, 3, 40, 46);
  tau_hold("tau_fraction_max_above", "iso_above");
  tau_params.delete();
  corner_clear();
  wait_crossings(2);
  tau_close_cases();
  tau_stop();
endtask

// Tau registers: reset values, read-back in IDLE, refused writes in a run
task automatic test_tau_registers();
  logic [31:0] data;
  reg_expect(TAU_SEED_THRESHOLD_ADDR, 32'(TAU_SEED_THRESHOLD_RESET));
  reg_expect(TAU_ISO_FRACTION_ADDR, 32'(TAU_ISO_FRACTION_RESET));

  // Field widths, strobes and the unlisted words of the range
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'hFFFF_FFFF);
  reg_expect(TAU_SEED_THRESHOLD_ADDR, 32'h0000_07FF);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'hFFFF_F9FF, 4'b0010);
  reg_expect(TAU_SEED_THRESHOLD_ADDR, 32'h0000_01FF);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'h0000_002C, 4'b0001);
  reg_expect(TAU_SEED_THRESHOLD_ADDR, 32'h0000_012C);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'hFFFF_FFFF, 4'b1100);
  reg_expect(TAU_SEED_THRESHOLD_ADDR, 32'h0000_012C);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'hFFFF_FFFF);
  reg_expect(TAU_ISO_FRACTION_ADDR, 32'h0000_00FF);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'h4000_0040, 4'b1001);
  reg_expect(TAU_ISO_FRACTION_ADDR, 32'h0000_0040);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'h0000_0000, 4'b0000);
  reg_expect(TAU_ISO_FRACTION_ADDR, 32'h0000_0040);
  reg_read(TAU_SEED_THRESHOLD_ADDR + 20'h2, data);
  reg_read(TAU_PHYS_BASE + 20'h8, data);
  reg_read(TAU_PHYS_END - 20'h3, data);
  reg_write(TAU_PHYS_BASE + 20'h8, 32'h1);
  reg_write(TAU_PHYS_END - 20'h3, 32'h1);

  // Threshold 300 and fraction 64 from here on
  write_trig(0);
  phy.random_skews();
  tau_open_cases();
  start_crossings(TAU_ORBIT);
  tau_hold_towers();
  wait_crossings(2);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'd5);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'd1);
  reg_expect(TAU_SEED_THRESHOLD_ADDR, 32'd300);
  reg_expect(STATUS_ADDR, 32'(RUN_STARTING), 32'h3);
  wait_boundary();
  wait_boundary();
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'(RUN_RUNNING), 32'h3);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
  events_at_clear = ro.events;
  gt.arm();
  ro.ready_percent          = 60;
  timing.accept_denominator = 12;
  timing.accepts_on         = 1;

  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'd2047);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'd0, 4'b0001);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'd0);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'd255, 4'b0001);
  reg_expect(TAU_SEED_THRESHOLD_ADDR, 32'd300);
  reg_expect(TAU_ISO_FRACTION_ADDR, 32'd64);
  tau_register_cases("run");

  // STOPPING refuses them too, and the copies in IDLE keep the values. Random
  // accepts end first, because one in the crossing of the stop may be taken or
  // not, and the testbench would wait for its event.
  timing.accepts_on = 0;
  wait_boundary();
  wait_crossings(2);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);
  reg_expect(STATUS_ADDR, 32'(RUN_STOPPING), 32'h3);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'd7);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'd9);
  wait_boundary();
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
  reg_expect(TAU_SEED_THRESHOLD_ADDR, 32'd300);
  reg_expect(TAU_ISO_FRACTION_ADDR, 32'd64);
  wait_boundary();
  wait_crossings(2);
  tau_register_cases("idle");
  corner_clear();
  wait_crossings(2);
  drain_readout();
  tau_close_cases();
endtask

// At threshold 300 a total of 350 seeds and one of 280 does not. With
// fraction 64 a cluster of 600 is isolated with a ring of 300 and not with
// one of 301. Each refused value would change one of these.
task automatic tau_register_cases(string state);
  corner_clear();
  tau_tower(1, 2, 200, 150);
  tau_hold({"tau_register_seed_", state}, "one_tau");
  corner_clear();
  tau_tower(1, 2, 180, 100);
  tau_hold({"tau_register_low_", state}, "no_tau");
  tau_params["fraction"] = 64;
  corner_clear();
  tau_tower(1, 5, 400, 0);
  tau_tower(2, 5, 0, 200);
  tau_tower(3, 5, 0, 150);
  tau_tower(3, 4, 150, 0);
  tau_hold({"tau_register_iso_", state}, "iso_equal");
  tau_tower(3, 4, 151, 0);
  tau_hold({"tau_register_ring_", state}, "iso_above");
  tau_params.delete();
endtask

// ----------------------------------------------------------------------------
// Readout burst: eight accepts in consecutive crossings every 128 crossings
// ----------------------------------------------------------------------------
localparam int TAU_BURSTS = 8;
localparam int TAU_BURST_ACCEPTS = 8;
localparam int TAU_BURST_SPACING = 128;
localparam int TAU_BURST_CROSSINGS = 2560;

task automatic test_tau_burst();
  longint base;
  longint accepts;
  longint first_cycle;
  longint last_end;
  longint longest;
  int     densest;

  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  reg_write(L1_LATENCY_ADDR, L1_LATENCY_MIN);
  tau_records_min = 1;
  write_trig(0);
  phy.random_skews();
  start_crossings(256);
  start_run();
  ro.ready_percent     = 50;
  timing.accept_window = TAU_BURST_SPACING;
  timing.accept_limit  = TAU_BURST_ACCEPTS;
  soak_watching        = 1;
  fork
    soak_watch();
  join_none

  base = timing.crossings + 2;
  for (int burst = 0; burst < TAU_BURSTS; burst++) begin
    for (int k = 0; k < TAU_BURST_ACCEPTS; k++) begin
      timing.accept_plan[base+TAU_BURST_SPACING*burst+k] = 1;
    end
  end
  while (timing.crossings < base + TAU_BURST_CROSSINGS) begin
    soak_read_status();
    wait_cycles($urandom_range(40, 0));
  end
  accepts = timing.accepts_sent;
  drain_readout();
  soak_watching = 0;

  // Longest burst, from its first accept to the last word of its last event
  longest = 0;
  for (int burst = 0; burst < TAU_BURSTS; burst++) begin
    if (soak_end_cycles.size() < TAU_BURST_ACCEPTS * (burst + 1)) break;
    first_cycle = soak_accept_cycles[TAU_BURST_ACCEPTS*burst];
    last_end    = soak_end_cycles[TAU_BURST_ACCEPTS*(burst+1)-1];
    if (last_end - first_cycle > longest) longest = last_end - first_cycle;
  end
  densest = soak_densest();
  if (accepts != TAU_BURSTS * TAU_BURST_ACCEPTS)
    fail($sformatf("%0d accepts sent, %0d planned", accepts, TAU_BURSTS * TAU_BURST_ACCEPTS));
  if (densest > TAU_BURST_ACCEPTS)
    fail($sformatf("%0d accepts in one window of %0d crossings", densest, TAU_BURST_SPACING));
  if (ro.busy_cycles != 0) fail($sformatf("busy_o high for %0d cycles", ro.busy_cycles));
  if (ro.events != accepts) fail($sformatf("%0d events for %0d accepts", ro.events, accepts));
  note($sformatf(
       "burst: %0d accepts, %0d events, %0d words, peak occupancy %0d (testbench), %0d (RO_STATUS, %0d reads)",
       accepts,
       ro.events,
       ro.words_taken,
       soak_peak,
       soak_status_peak,
       soak_status_reads
       ));
  note($sformatf(
       "burst: longest burst %0d cycles from its first accept to its last word, sink ready in %0d of %0d cycles",
       longest,
       soak_ready_cycles,
       soak_cycles
       ));
  check_readout_counters(0);
  stop_run();
endtask

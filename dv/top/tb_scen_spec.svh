// ============================================================================
// tb_scen_spec.svh : register rules, event counter and derandomizer edges
// ============================================================================

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit spec_test_cycles(string name, output longint cycles);
  case (name)
    "spec_registers": cycles = 20000;
    "spec_ecr":       cycles = 30000;
    "spec_busy":      cycles = 120000;
    "spec_dropped":   cycles = 120000;
    default: begin
      cycles = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

task automatic run_spec_test(string name, output bit found);
  found = 1;
  case (name)
    "spec_registers": test_spec_registers();
    "spec_ecr":       test_spec_ecr();
    "spec_busy":      test_spec_busy();
    "spec_dropped":   test_spec_dropped();
    default:          found = 0;
  endcase
endtask

// ----------------------------------------------------------------------------
// Derandomizer figures of the specification
// ----------------------------------------------------------------------------
localparam int SPEC_SLOTS = 16;
localparam int SPEC_BUSY_FREE = 4;
localparam int SPEC_FREE_LEAD = 2;
localparam int SPEC_TAKEN_SHOWN = 3;
localparam int SPEC_HEADER_WORDS = 2;
localparam int SPEC_BASE_WORDS = 20;
localparam int SPEC_TAU_WORDS = 8;
localparam int SPEC_DROPPED_MAX = 4095;
localparam int SPEC_STATUS_BUSY_BIT = 4;
localparam int SPEC_RO_BUSY_BIT = 5;

longint spec_pending[$];
longint spec_taken[$];
longint spec_ends[$];
longint spec_accepts_seen;
longint spec_events_seen;
longint spec_drops;
longint spec_busy_cycles;
longint spec_busy_rises;
longint spec_busy_checked;
bit spec_busy_last;
bit spec_watching;

function automatic int spec_ended_by(longint last_cycle);
  int count;
  count = 0;
  foreach (spec_ends[i]) if (spec_ends[i] <= last_cycle) count++;
  return count;
endfunction

function automatic int spec_taken_by(longint shown_cycle);
  int count;
  count = 0;
  foreach (spec_taken[i]) if (spec_taken[i] + SPEC_TAKEN_SHOWN <= shown_cycle) count++;
  return count;
endfunction

// Slots held at edge k: taken from c + 3, freed from x + 1
function automatic int spec_held_at(longint k);
  return spec_taken_by(k) - spec_ended_by(k - 1);
endfunction

// Runs at every falling edge, where busy_o already holds the value of the
// next rising edge and every word and accept up to the last edge is known.
// An accept is decided two cycles after its phase-0 cycle, once every last
// word that can free a slot for it has been seen.
task automatic spec_watch();
  longint edge_cycle;
  longint accept_cycle;
  int     held;
  bit     busy_expected;
  while (spec_watching) begin
    @(negedge clk_i);
    edge_cycle = cycle;

    // Accepts and last words of the edges already processed
    while (spec_accepts_seen < timing.accepts_sent) begin
      spec_accepts_seen++;
      spec_pending.push_back(timing.expected[$].cycle);
    end
    while (spec_events_seen < ro.events) begin
      spec_events_seen++;
      spec_ends.push_back(ro.last_end);
    end

    // Free-slot rule of each accept
    while (spec_pending.size() > 0 && spec_pending[0] + SPEC_FREE_LEAD < edge_cycle) begin
      accept_cycle = spec_pending.pop_front();
      if (spec_taken.size() - spec_ended_by(accept_cycle + SPEC_FREE_LEAD) < SPEC_SLOTS) begin
        spec_taken.push_back(accept_cycle);
      end else begin
        spec_drops++;
        note($sformatf("accept at %0d finds no free slot", accept_cycle));
      end
    end

    // busy_o of the coming edge
    held          = spec_held_at(edge_cycle);
    busy_expected = (SPEC_SLOTS - held) < SPEC_BUSY_FREE;
    spec_busy_checked++;
    if (busy_o !== busy_expected) begin
      fail($sformatf(
           "busy_o %b at cycle %0d, expected %0d with %0d slots held",
           busy_o,
           edge_cycle,
           busy_expected,
           held
           ));
    end
    if (busy_expected) spec_busy_cycles++;
    if (busy_expected && !spec_busy_last) spec_busy_rises++;
    spec_busy_last = busy_expected;
  end
endtask

task automatic spec_watch_start();
  spec_pending.delete();
  spec_taken.delete();
  spec_ends.delete();
  spec_accepts_seen = timing.accepts_sent;
  spec_events_seen  = ro.events;
  spec_drops        = 0;
  spec_busy_cycles  = 0;
  spec_busy_rises   = 0;
  spec_busy_checked = 0;
  spec_busy_last    = 0;
  spec_watching     = 1;
  fork
    spec_watch();
  join_none
endtask

task automatic spec_watch_stop();
  spec_watching = 0;
  wait_cycles(2);
  note($sformatf(
       "busy_o checked on %0d edges, high on %0d in %0d spans, %0d accepts without a slot",
       spec_busy_checked,
       spec_busy_cycles,
       spec_busy_rises,
       spec_drops
       ));
endtask

// ----------------------------------------------------------------------------
// Sink control, one word at a time
// ----------------------------------------------------------------------------
// The sink's ready for edge k + 1 is drawn at edge k, so clearing the stall at
// the falling edge before k lets exactly the word of edge k + 1 through.
task automatic spec_pass_word_at(longint word_cycle);
  while (cycle < word_cycle - 1) @(negedge clk_i);
  if (cycle != word_cycle - 1) begin
    fail($sformatf("word planned at cycle %0d, too late at %0d", word_cycle, cycle));
    return;
  end
  ro.stall = 0;
  @(negedge clk_i);
  ro.stall = 1;
  @(negedge clk_i);
endtask

function automatic int spec_event_words(int pre, int post);
  return SPEC_HEADER_WORDS + SPEC_BASE_WORDS * (pre + post + 1) + SPEC_TAU_WORDS;
endfunction

// Takes words of the oldest event until only its last word is left
task automatic spec_hold_last_word(int event_words);
  int tries;
  tries = 0;
  @(negedge clk_i);
  while (ro.words.size() != event_words - 1) begin
    if (ro.words.size() > event_words - 1 || tries > 4 * event_words + 400) begin
      fail($sformatf(
           "oldest event holds %0d words, cannot stop before its last one", ro.words.size()));
      return;
    end
    spec_pass_word_at(cycle + 1);
    tries++;
  end
  if (ro_tvalid_o !== 1'b1 || ro_tlast_o !== 1'b1) fail("last word of the event not waiting");
endtask

// Phase-0 cycle of the next crossing, at the falling edge before the current one
task automatic spec_next_phase0(output longint phase0);
  do @(negedge clk_i); while (timing.hist_cycle[timing.seq] != cycle);
  phase0 = cycle + CROSSING_CYCLES;
endtask

// One accept at phase-0 cycle c with the last word of the oldest event taken at
// c + offset. The slot counts for the accept exactly when offset <= 2.
task automatic spec_meet(int offset, int event_words);
  longint phase0;
  longint drops_before;
  longint lost;
  logic [31:0] data;
  spec_hold_last_word(event_words);
  spec_next_phase0(phase0);
  drops_before          = spec_drops;
  timing.accept_request = 1;
  spec_pass_word_at(phase0 + offset);
  if (ro.last_end != phase0 + offset) begin
    fail($sformatf("last word at cycle %0d, planned at %0d", ro.last_end, phase0 + offset));
  end
  while (cycle < phase0 + SPEC_TAKEN_SHOWN + 3) @(negedge clk_i);
  if ((spec_drops != drops_before) != (offset > SPEC_FREE_LEAD)) begin
    fail($sformatf(
         "accept at %0d with the last word at offset %0d: %0d drops by the slot rule",
         phase0,
         offset,
         spec_drops - drops_before
         ));
  end
  reg_read(RO_LOST_ADDR, data);
  if (longint'(data) != spec_drops)
    fail($sformatf("RO_LOST %0d after the accept at %0d, expected %0d", data, phase0, spec_drops));
  note($sformatf(
       "accept at %0d, last word at offset %0d, %s",
       phase0,
       offset,
       (offset > SPEC_FREE_LEAD) ? "dropped" : "taken"
       ));
endtask

// Accepts in consecutive crossings while the sink is stalled
task automatic spec_send_accepts(int count);
  for (int i = 0; i < count; i++) begin
    timing.accept_request = 1;
    wait_crossings(1);
  end
  wait_crossings(1);
endtask

// One accept with an empty derandomizer, which reports the drops before it
task automatic spec_final_accept();
  int waited;
  ro.stall         = 0;
  ro.ready_percent = 100;
  waited           = 0;
  while (waited < 600 && spec_taken.size() + spec_pending.size() > spec_ends.size()) begin
    wait_crossings(1);
    waited++;
  end
  timing.accept_request = 1;
  wait_crossings(4);
  drain_readout(600);
endtask

task automatic spec_check_status_busy(bit busy);
  logic [31:0] status;
  logic [31:0] ro_status;
  reg_read(STATUS_ADDR, status);
  reg_read(RO_STATUS_ADDR, ro_status);
  if (status[SPEC_STATUS_BUSY_BIT] !== busy || ro_status[SPEC_RO_BUSY_BIT] !== busy) begin
    fail($sformatf("STATUS %08x and RO_STATUS %08x, expected busy %0d", status, ro_status, busy));
  end
endtask

// ----------------------------------------------------------------------------
// Register rules
// ----------------------------------------------------------------------------
typedef struct {
  logic [REG_ADDR_W-1:0] addr;
  logic [31:0]           value;
} spec_reg_t;

// Reset values of the specification, before any strobe
task automatic spec_reset_reads();
  spec_reg_t table_values[$];
  table_values = '{
      '{ID_ADDR, 32'hDB4C_0100},
      '{CONTROL_ADDR, 32'h0},
      '{STATUS_ADDR, 32'h0},
      '{ORBIT_LENGTH_ADDR, 32'd3564},
      '{STROBE_CONFIRM_ADDR, 32'd3},
      '{BCN_ADDR, 32'h0},
      '{ORBIT_COUNT_ADDR, 32'h0},
      '{EVENT_COUNT_ADDR, 32'h0},
      '{STROBE_ERRORS_ADDR, 32'h0},
      '{ORBIT_ERRORS_ADDR, 32'h0},
      '{RO_STATUS_ADDR, 32'd16},
      '{RO_LOST_ADDR, 32'h0},
      '{RO_EVENTS_ADDR, 32'h0},
      '{SPY_CONTROL_ADDR, 32'h0},
      '{PLAYBACK_ADDR, 32'h0},
      '{IN_SPY_CONFIG_ADDR, 32'h0},
      '{OUT_SPY_CONFIG_ADDR, 32'h0},
      '{SPY_STATUS_ADDR, 32'h0},
      '{BCN_OFFSET_ADDR, 32'h0},
      '{ALIGN_LATENCY_ADDR, 32'd30},
      '{LANE_ENABLE0_ADDR, NUM_LANES >= 32 ? 32'hFFFF_FFFF : (32'd1 << NUM_LANES) - 1},
      '{LANE_ENABLE1_ADDR, NUM_LANES > 32 ? (32'd1 << (NUM_LANES - 32)) - 1 : 32'h0},
      '{LOCK_GOOD_ADDR, 32'd3},
      '{LOCK_BAD_ADDR, 32'd3},
      '{BCN_ERR_LIMIT_ADDR, 32'd3},
      '{EG_SEED_THRESHOLD_ADDR, 32'd8},
      '{EG_HAD_FRACTION_ADDR, 32'd32},
      '{EG_ISO_FRACTION_ADDR, 32'd32},
      '{JET_SEED_THRESHOLD_ADDR, 32'd16},
      '{PU_THRESHOLD_ADDR, 32'd8},
      '{HT_THRESHOLD_ADDR, 32'd30},
      '{L1_LATENCY_ADDR, 32'd100},
      '{READOUT_WINDOW_ADDR, 32'h0},
      '{TAU_SEED_THRESHOLD_ADDR, 32'd8},
      '{TAU_ISO_FRACTION_ADDR, 32'd32},
      '{CAL_BASE, 32'h0001_0000},
      '{CAL_BASE + 20'h4, 32'h0001_0000},
      '{CAL_BASE + REG_ADDR_W'(8 * (NUM_TOWERS - 1) + 4), 32'h0001_0000},
      '{TRIG_BASE, 32'h0},
      '{TRIG_BASE + REG_ADDR_W'(8 * (CORE_PHI - 1) + 4), 32'h0}
  };
  foreach (table_values[i]) reg_expect(table_values[i].addr, table_values[i].value);
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    for (int offset = 0; offset <= int'(LANE_UNLOCKED_OFS); offset += 4) begin
      reg_expect(lane_reg(lane, REG_ADDR_W'(offset)), 32'h0);
    end
  end
endtask

// Each write is checked for PSLVERR against the register model, then read back
task automatic spec_write_read(logic [REG_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                               logic [31:0] expected);
  reg_write(addr, data, strb);
  reg_expect(addr, expected);
endtask

// PSLVERR on both accesses by the register model, PRDATA 0 on the read
task automatic spec_unlisted(logic [REG_ADDR_W-1:0] addr);
  logic [31:0] data;
  reg_write(addr, 32'hFFFF_FFFF);
  reg_read(addr, data);
  if (data !== 32'h0) fail($sformatf("unlisted address %05x reads %08x", addr, data));
endtask

task automatic spec_range_writes();

  // Field edges and values outside them
  spec_write_read(ORBIT_LENGTH_ADDR, 32'd15, 4'hF, 32'd3564);
  spec_write_read(ORBIT_LENGTH_ADDR, 32'd16, 4'hF, 32'd16);
  spec_write_read(ORBIT_LENGTH_ADDR, 32'd4095, 4'hF, 32'd4095);
  spec_write_read(ORBIT_LENGTH_ADDR, 32'h0000_1000, 4'hF, 32'd4095);
  spec_write_read(ORBIT_LENGTH_ADDR, 32'hFFFF_F010, 4'hF, 32'd16);
  spec_write_read(STROBE_CONFIRM_ADDR, 32'd0, 4'hF, 32'd3);
  spec_write_read(STROBE_CONFIRM_ADDR, 32'd15, 4'hF, 32'd15);
  spec_write_read(STROBE_CONFIRM_ADDR, 32'h10, 4'hF, 32'd15);
  spec_write_read(STROBE_CONFIRM_ADDR, 32'd1, 4'hF, 32'd1);
  spec_write_read(BCN_OFFSET_ADDR, 32'd15, 4'hF, 32'd15);
  spec_write_read(BCN_OFFSET_ADDR, 32'd16, 4'hF, 32'd15);
  spec_write_read(BCN_OFFSET_ADDR, 32'hFFF, 4'hF, 32'd15);
  spec_write_read(BCN_OFFSET_ADDR, 32'hFFFF_F000, 4'hF, 32'd0);
  spec_write_read(ALIGN_LATENCY_ADDR, 32'd27, 4'hF, 32'd30);
  spec_write_read(ALIGN_LATENCY_ADDR, 32'd28, 4'hF, 32'd28);
  spec_write_read(ALIGN_LATENCY_ADDR, 32'd34, 4'hF, 32'd34);
  spec_write_read(ALIGN_LATENCY_ADDR, 32'd35, 4'hF, 32'd34);
  spec_write_read(ALIGN_LATENCY_ADDR, 32'h40 | 32'd30, 4'hF, 32'd30);
  spec_write_read(LOCK_GOOD_ADDR, 32'd0, 4'hF, 32'd3);
  spec_write_read(LOCK_GOOD_ADDR, 32'h10, 4'hF, 32'd3);
  spec_write_read(LOCK_GOOD_ADDR, 32'd15, 4'hF, 32'd15);
  spec_write_read(LOCK_GOOD_ADDR, 32'd1, 4'hF, 32'd1);
  spec_write_read(LOCK_BAD_ADDR, 32'd0, 4'hF, 32'd3);
  spec_write_read(LOCK_BAD_ADDR, 32'hFFFF_FFFF, 4'hF, 32'd15);
  spec_write_read(BCN_ERR_LIMIT_ADDR, 32'h20, 4'hF, 32'd3);
  spec_write_read(BCN_ERR_LIMIT_ADDR, 32'd1, 4'hF, 32'd1);
  spec_write_read(L1_LATENCY_ADDR, 32'd15, 4'hF, 32'd100);
  spec_write_read(L1_LATENCY_ADDR, 32'd16, 4'hF, 32'd16);
  spec_write_read(L1_LATENCY_ADDR, 32'd500, 4'hF, 32'd500);
  spec_write_read(L1_LATENCY_ADDR, 32'd501, 4'hF, 32'd500);
  spec_write_read(L1_LATENCY_ADDR, 32'h200 | 32'd100, 4'hF, 32'd100);

  // Windows up to three crossings
  spec_write_read(READOUT_WINDOW_ADDR, 32'h3, 4'hF, 32'h0);
  spec_write_read(READOUT_WINDOW_ADDR, 32'hC, 4'hF, 32'h0);
  spec_write_read(READOUT_WINDOW_ADDR, 32'h2, 4'hF, 32'h2);
  spec_write_read(READOUT_WINDOW_ADDR, 32'h6, 4'hF, 32'h2);
  spec_write_read(READOUT_WINDOW_ADDR, 32'h8, 4'hF, 32'h8);
  spec_write_read(READOUT_WINDOW_ADDR, 32'h9, 4'hF, 32'h8);
  spec_write_read(READOUT_WINDOW_ADDR, 32'hFFFF_FFF5, 4'hF, 32'h5);
  spec_write_read(READOUT_WINDOW_ADDR, 32'h0, 4'hF, 32'h0);

  // Range checks on the value that the strobes leave
  spec_write_read(ORBIT_LENGTH_ADDR, 32'h0000_0100, 4'hF, 32'h100);
  spec_write_read(ORBIT_LENGTH_ADDR, 32'h0000_0000, 4'b0010, 32'h100);
  spec_write_read(ORBIT_LENGTH_ADDR, 32'h0000_000F, 4'b0001, 32'h10F);
  spec_write_read(ORBIT_LENGTH_ADDR, 32'h0000_0000, 4'b0010, 32'h10F);
  spec_write_read(ORBIT_LENGTH_ADDR, 32'h0000_0000, 4'b0001, 32'h100);
  spec_write_read(L1_LATENCY_ADDR, 32'd100, 4'hF, 32'd100);
  spec_write_read(L1_LATENCY_ADDR, 32'h0000_0100, 4'b0010, 32'h164);
  spec_write_read(L1_LATENCY_ADDR, 32'h0000_00FF, 4'b0001, 32'h164);
  spec_write_read(L1_LATENCY_ADDR, 32'h0000_000F, 4'b0001, 32'h10F);
  spec_write_read(L1_LATENCY_ADDR, 32'h0000_0000, 4'b0010, 32'h10F);
  spec_write_read(L1_LATENCY_ADDR, 32'hFFFF_FFFF, 4'b0000, 32'h10F);
  spec_write_read(L1_LATENCY_ADDR, 32'h0000_FF00, 4'b1100, 32'h10F);
  spec_write_read(HT_THRESHOLD_ADDR, 32'h00AB_0000, 4'b0100, 32'h3_001E);
  spec_write_read(HT_THRESHOLD_ADDR, 32'h0000_1200, 4'b0010, 32'h3_121E);
  spec_write_read(TAU_SEED_THRESHOLD_ADDR, 32'd2047, 4'hF, 32'd2047);
  spec_write_read(TAU_SEED_THRESHOLD_ADDR, 32'h0000_0000, 4'b0001, 32'h700);
  spec_write_read(TAU_SEED_THRESHOLD_ADDR, 32'h0000_F900, 4'b0010, 32'h100);
  spec_write_read(TAU_SEED_THRESHOLD_ADDR, 32'hFFFF_FFFF, 4'b1100, 32'h100);
  spec_write_read(TAU_SEED_THRESHOLD_ADDR, 32'd0, 4'hF, 32'd0);
  spec_write_read(TAU_ISO_FRACTION_ADDR, 32'd255, 4'hF, 32'd255);
  spec_write_read(TAU_ISO_FRACTION_ADDR, 32'h0000_0000, 4'b1110, 32'd255);
  spec_write_read(TAU_ISO_FRACTION_ADDR, 32'hFFFF_FF00, 4'b0001, 32'd0);

  // Unused bits
  spec_write_read(EG_SEED_THRESHOLD_ADDR, 32'hFFFF_FFFF, 4'hF, 32'h3FF);
  spec_write_read(EG_HAD_FRACTION_ADDR, 32'hFFFF_FFFF, 4'hF, 32'hFF);
  spec_write_read(EG_ISO_FRACTION_ADDR, 32'hFFFF_FFFF, 4'hF, 32'hFF);
  spec_write_read(JET_SEED_THRESHOLD_ADDR, 32'hFFFF_FFFF, 4'hF, 32'h7FFF);
  spec_write_read(PU_THRESHOLD_ADDR, 32'hFFFF_FFFF, 4'hF, 32'h7FF);
  spec_write_read(HT_THRESHOLD_ADDR, 32'hFFFF_FFFF, 4'hF, 32'h3FFFF);
  spec_write_read(TAU_SEED_THRESHOLD_ADDR, 32'hFFFF_FFFF, 4'hF, 32'h7FF);
  spec_write_read(TAU_ISO_FRACTION_ADDR, 32'hFFFF_FFFF, 4'hF, 32'hFF);
  spec_write_read(IN_SPY_CONFIG_ADDR, 32'hFFFF_FFFF, 4'hF, 32'h0FFF_00F7);
  spec_write_read(OUT_SPY_CONFIG_ADDR, 32'hFFFF_FFFF, 4'hF, 32'h0FFF_01F7);
  spec_write_read(CAL_BASE + 20'h8, 32'hFFFF_FFFF, 4'hF, 32'h1FFF_FFFF);
  spec_write_read(LANE_ENABLE0_ADDR, 32'h0, 4'hF, 32'h0);
  spec_write_read(LANE_ENABLE0_ADDR, 32'hFFFF_FFFF, 4'hF,
                  NUM_LANES >= 32 ? 32'hFFFF_FFFF : (32'd1 << NUM_LANES) - 1);

  // COS and SIN sign extension
  spec_write_read(TRIG_BASE, 32'h0000_0800, 4'hF, 32'hFFFF_F800);
  spec_write_read(TRIG_BASE, 32'h0000_07FF, 4'hF, 32'h0000_07FF);
  spec_write_read(TRIG_BASE + 20'h4, 32'hFFFF_FFFF, 4'hF, 32'hFFFF_FFFF);
  spec_write_read(TRIG_BASE + 20'h4, 32'h0000_F000, 4'hF, 32'h0);
  spec_write_read(TRIG_BASE + 20'h4, 32'h0000_0080, 4'b0010, 32'h0);
  spec_write_read(TRIG_BASE + 20'h4, 32'h0000_0880, 4'b0011, 32'hFFFF_F880);

  // Address bits [1:0]
  spec_write_read(ORBIT_LENGTH_ADDR + 20'h2, 32'd200, 4'hF, 32'd200);
  reg_expect(ORBIT_LENGTH_ADDR + 20'h3, 32'd200);
  reg_expect(ID_ADDR + 20'h1, 32'hDB4C_0100);
  spec_write_read(L1_LATENCY_ADDR + 20'h1, 32'd15, 4'hF, 32'h10F);
  spec_write_read(L1_LATENCY_ADDR + 20'h3, 32'd40, 4'hF, 32'd40);
  reg_write(BCN_ADDR + 20'h2, 32'h1);
  reg_write(CONTROL_ADDR + 20'h1, 32'(1) << CONTROL_STOP_BIT);
  reg_expect(CONTROL_ADDR + 20'h2, 32'h0);
  spec_write_read(TAU_ISO_FRACTION_ADDR + 20'h3, 32'd77, 4'hF, 32'd77);
  reg_expect(TAU_ISO_FRACTION_ADDR, 32'd77);

  // Unlisted words around and inside the tau range
  spec_unlisted(20'h011BC);
  spec_unlisted(20'h011C8);
  spec_unlisted(20'h011FF);
  spec_unlisted(20'h01200);

  // Reset values back, so that the copies of the run change nothing else
  reg_write(ORBIT_LENGTH_ADDR, 32'd3564);
  reg_write(STROBE_CONFIRM_ADDR, 32'd3);
  reg_write(LOCK_GOOD_ADDR, 32'd3);
  reg_write(LOCK_BAD_ADDR, 32'd3);
  reg_write(BCN_ERR_LIMIT_ADDR, 32'd3);
  reg_write(L1_LATENCY_ADDR, 32'd100);
  reg_write(EG_SEED_THRESHOLD_ADDR, 32'd8);
  reg_write(EG_HAD_FRACTION_ADDR, 32'd32);
  reg_write(EG_ISO_FRACTION_ADDR, 32'd32);
  reg_write(JET_SEED_THRESHOLD_ADDR, 32'd16);
  reg_write(PU_THRESHOLD_ADDR, 32'd8);
  reg_write(HT_THRESHOLD_ADDR, 32'd30);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'd8);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'd32);
  reg_write(IN_SPY_CONFIG_ADDR, 32'h0);
  reg_write(OUT_SPY_CONFIG_ADDR, 32'h0);
  reg_write(CAL_BASE + 20'h8, 32'h0001_0000);
endtask

// Control writes that combine a legal and a refused command change nothing
task automatic spec_control_writes();
  logic [31:0] data;

  // A strobe outside phase 0 makes STROBE_ERRORS 1
  timing.strobe_glitch_phase = 5;
  wait_crossings(3);
  reg_expect(STROBE_ERRORS_ADDR, 32'd1);

  reg_write(CONTROL_ADDR, (32'(1) << CONTROL_START_BIT) | (32'(1) << CONTROL_STOP_BIT));
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
  reg_write(CONTROL_ADDR, (32'(1) << CONTROL_CLEAR_BIT) | (32'(1) << CONTROL_STOP_BIT));
  reg_expect(STROBE_ERRORS_ADDR, 32'd1);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT, 4'b1110);
  reg_expect(STROBE_ERRORS_ADDR, 32'd1);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT, 4'b0010);
  wait_boundary();
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
  reg_read(CONTROL_ADDR, data);
  if (data !== 32'h0) fail($sformatf("CONTROL reads %08x", data));
  reg_read(SPY_CONTROL_ADDR, data);
  if (data !== 32'h0) fail($sformatf("SPY_CONTROL reads %08x", data));
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_CLEAR_BIT);
  reg_expect(STROBE_ERRORS_ADDR, 32'd0);
endtask

task automatic test_spec_registers();
  logic [31:0] data;
  spec_reset_reads();
  spec_range_writes();

  // Phase acquired by the first strobe, orbit by the first marker
  write_trig(0);
  phy.random_skews();
  reg_write(ORBIT_LENGTH_ADDR, 32'd64);
  timing.restart();
  @(negedge clk_i);
  timing.enabled = 1;
  wait_crossings(4);
  reg_expect(STATUS_ADDR, 32'h4, 32'h1F);
  reg_read(BCN_ADDR, data);
  timing.marker_request = 1;
  wait_boundary();
  note("first orbit marker sent");
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'hC, 32'h1F);

  spec_control_writes();
  start_run();

  // Refused whatever the strobes
  reg_write(ORBIT_LENGTH_ADDR, 32'd64, 4'h0);
  reg_write(STROBE_CONFIRM_ADDR, 32'd3, 4'h0);
  reg_write(L1_LATENCY_ADDR, 32'd100, 4'h0);
  reg_write(CAL_BASE, 32'h0, 4'h0);
  reg_write(TAU_SEED_THRESHOLD_ADDR, 32'd8, 4'h0);
  reg_write(TAU_ISO_FRACTION_ADDR, 32'd32, 4'h0);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_START_BIT);
  reg_write(CONTROL_ADDR, (32'(1) << CONTROL_START_BIT) | (32'(1) << CONTROL_STOP_BIT));
  reg_expect(STATUS_ADDR, 32'hE, 32'h1F);

  ro.ready_percent          = 50;
  timing.accept_denominator = 10;
  timing.accepts_on         = 1;
  wait_crossings(120);
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);

  // STOP and CLEAR_COUNTERS together in RUNNING do both
  timing.strobe_glitch_phase = 3;
  wait_crossings(3);
  reg_expect(STROBE_ERRORS_ADDR, 32'd1);
  reg_write(CONTROL_ADDR, (32'(1) << CONTROL_CLEAR_BIT) | (32'(1) << CONTROL_STOP_BIT));
  reg_expect(STROBE_ERRORS_ADDR, 32'd0);
  wait_boundary();
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);
endtask

// ----------------------------------------------------------------------------
// Event counter reset
// ----------------------------------------------------------------------------
task automatic spec_ecr_now();
  timing.ecr_request = 1;
  wait_crossings(2);
  reg_expect(EVENT_COUNT_ADDR, 32'(timing.event_count));
endtask

task automatic spec_accepts(int count);
  for (int i = 0; i < count; i++) begin
    timing.accept_request = 1;
    wait_crossings(3);
  end
endtask

task automatic test_spec_ecr();
  longint events_before;
  write_trig(0);
  reg_write(L1_LATENCY_ADDR, 32'd40);
  reg_write(READOUT_WINDOW_ADDR, 32'h1);
  phy.random_skews();
  start_crossings(64);

  // ECR in IDLE on a count of zero, then a first run of five events
  spec_ecr_now();
  start_run();
  ro.ready_percent = 70;
  spec_accepts(5);
  wait_crossings(10);
  reg_expect(EVENT_COUNT_ADDR, 32'd5);

  // Alone in RUNNING, then with an accept, then the crossing after an accept
  spec_ecr_now();
  spec_accepts(3);
  timing.ecr_request    = 1;
  timing.accept_request = 1;
  wait_crossings(2);
  reg_expect(EVENT_COUNT_ADDR, 32'd1);
  spec_accepts(2);
  timing.accept_request = 1;
  wait_crossings(1);
  timing.ecr_request = 1;
  wait_crossings(2);
  reg_expect(EVENT_COUNT_ADDR, 32'd0);
  spec_accepts(4);
  drain_readout();

  // Outside phase 0 the marker, accept and ECR inputs are ignored
  events_before = ro.events;
  for (int phase = 1; phase < CROSSING_CYCLES; phase++) begin
    timing.off_phase_at     = phase;
    timing.off_phase_pulses = 3'b111;
    wait_crossings(2);
  end
  reg_expect(EVENT_COUNT_ADDR, 32'd4);
  reg_expect(ORBIT_ERRORS_ADDR, 32'd0);
  wait_crossings(60);
  if (ro.events != events_before) fail("an accept outside phase 0 gave an event");

  // Random accepts with ECR now and then
  ro.ready_percent          = 100;
  timing.accept_denominator = 6;
  timing.accepts_on         = 1;
  for (int i = 0; i < 6; i++) begin
    wait_crossings($urandom_range(30, 5));
    timing.ecr_request = 1;
  end
  wait_crossings(10);
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);

  // STOPPING, then IDLE: the count survives the run and ECR clears it
  wait_boundary();
  wait_crossings(2);
  reg_write(CONTROL_ADDR, 32'(1) << CONTROL_STOP_BIT);
  wait_crossings(1);
  timing.accept_request = 1;
  wait_crossings(2);
  reg_expect(EVENT_COUNT_ADDR, 32'(timing.event_count));
  timing.off_phase_at     = 6;
  timing.off_phase_pulses = 3'b100;
  wait_crossings(2);
  reg_expect(EVENT_COUNT_ADDR, 32'(timing.event_count));
  timing.ecr_request = 1;
  wait_crossings(2);
  reg_expect(EVENT_COUNT_ADDR, 32'd0);
  spec_accepts(2);
  wait_boundary();
  wait_crossings(2);
  reg_expect(STATUS_ADDR, 32'(RUN_IDLE), 32'h3);

  // Second run numbers from the count left by the first
  start_run();
  spec_accepts(3);
  reg_expect(EVENT_COUNT_ADDR, 32'd3);
  timing.ecr_request    = 1;
  timing.accept_request = 1;
  wait_crossings(4);
  drain_readout();
  check_readout_counters(0);
  stop_run();
  timing.ecr_request    = 1;
  timing.accept_request = 1;
  wait_crossings(2);
  reg_expect(EVENT_COUNT_ADDR, 32'd0);
endtask

// ----------------------------------------------------------------------------
// Free-slot timing and busy_o
// ----------------------------------------------------------------------------
task automatic test_spec_busy();
  int event_words;
  int offsets[$];
  phy.random_skews();
  write_trig(0);
  reg_write(L1_LATENCY_ADDR, 32'd16);
  reg_write(READOUT_WINDOW_ADDR, 32'h2);
  event_words = spec_event_words(2, 0);
  start_crossings(128);
  start_run();
  spec_watch_start();

  // Last word of the oldest event around the accept, with every slot held
  ro.stall         = 1;
  ro.ready_percent = 100;
  spec_send_accepts(SPEC_SLOTS);
  spec_check_status_busy(1);
  offsets = '{3, 2, 4, 1, 0, -1, 3, 2, -4};
  foreach (offsets[i]) begin
    spec_meet(offsets[i], event_words);
    if (offsets[i] > SPEC_FREE_LEAD) spec_send_accepts(1);
  end

  // The same at the busy threshold, where busy_o falls at x + 1 and rises at c + 3
  while (spec_taken.size() - spec_ends.size() > SPEC_SLOTS - SPEC_BUSY_FREE + 1) begin
    spec_hold_last_word(event_words);
    spec_pass_word_at(cycle + 1);
  end
  wait_crossings(1);
  spec_check_status_busy(1);
  offsets = '{-8, -5, -2, 0, 2, -1, 1};
  foreach (offsets[i]) spec_meet(offsets[i], event_words);

  // Random ready and dense accepts keep the derandomizer at its edge
  ro.stall                  = 0;
  timing.accept_denominator = 3;
  timing.accept_limit       = timing.accept_window + 1;
  timing.accepts_on         = 1;
  for (int span = 0; span < 12; span++) begin
    ro.ready_percent = (span % 3 == 2) ? 100 : $urandom_range(12, 2);
    wait_crossings(120);
  end
  timing.accepts_on = 0;
  spec_final_accept();
  spec_check_status_busy(0);
  spec_watch_stop();
  if (spec_busy_rises < 3) fail($sformatf("busy_o rose only %0d times", spec_busy_rises));
  reg_expect(RO_LOST_ADDR, 32'(spec_drops));
  reg_expect(RO_STATUS_ADDR, 32'd16);
  stop_run();
endtask

// ----------------------------------------------------------------------------
// Dropped-accept count of the event header
// ----------------------------------------------------------------------------
task automatic spec_drop_run(int drops);
  longint target;
  ro.stall                  = 1;
  timing.accept_denominator = 1;
  timing.accept_limit       = timing.accept_window + 1;
  target                    = timing.accepts_sent + SPEC_SLOTS + drops;
  timing.accepts_on         = 1;
  while (timing.accepts_sent < target) @(negedge clk_i);
  timing.accepts_on = 0;
  wait_crossings(2);
  spec_check_status_busy(1);
  reg_expect(RO_STATUS_ADDR, 32'h20);
endtask

task automatic test_spec_dropped();
  longint events_before;
  longint reported_before;
  phy.random_skews();
  write_trig(0);
  reg_write(L1_LATENCY_ADDR, 32'd16);
  start_crossings(256);
  start_run();
  spec_watch_start();

  // 4,095 drops fit the field, 4,100 saturate it
  for (int round = 0; round < 2; round++) begin
    int drops;
    drops = (round == 0) ? SPEC_DROPPED_MAX : SPEC_DROPPED_MAX + 5;
    spec_drop_run(drops);
    events_before   = ro.events;
    reported_before = ro.dropped_reported;
    spec_final_accept();
    if (ro.events != events_before + SPEC_SLOTS + 1) begin
      fail($sformatf(
           "%0d events after %0d drops, expected %0d",
           ro.events - events_before,
           drops,
           SPEC_SLOTS + 1
           ));
    end
    if (ro.dropped_reported - reported_before != SPEC_DROPPED_MAX) begin
      fail($sformatf(
           "headers report %0d drops after %0d, expected %0d",
           ro.dropped_reported - reported_before,
           drops,
           SPEC_DROPPED_MAX
           ));
    end
    reg_expect(RO_LOST_ADDR, 32'(spec_drops));
    reg_expect(EVENT_COUNT_ADDR, 32'(timing.event_count));
  end
  spec_check_status_busy(0);
  spec_watch_stop();
  if (spec_drops != 2 * SPEC_DROPPED_MAX + 5)
    fail($sformatf("%0d accepts without a slot, expected %0d", spec_drops, 2 * SPEC_DROPPED_MAX + 5
         ));
  stop_run();
endtask

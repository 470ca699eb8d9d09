// ============================================================================
// tb_scen_relock.svh : bad verify frame during a relock
// ============================================================================

// verilog_format: off
localparam int RELOCK_LOCK_GOOD = 12;
localparam int RELOCK_LOSS_DROP = 8;
localparam int RELOCK_BEFORE    = 6;
localparam int RELOCK_AFTER     = 6;
localparam int RELOCK_SLACK     = 4;
localparam int RELOCK_PINNED    = 90;

// Copy of LOCK_GOOD while lanes verify, in crossings after the boundary before
// the copy. A lane's twelfth good frame comes 14 frames after its first CRC fault.
localparam int COPY_LOCK_GOOD    = 15;
localparam int COPY_LANE_NEW     = 2;
localparam int COPY_LANE_EITHER  = 3;
localparam int COPY_LANE_OLD     = 5;
localparam int COPY_FAULT_NEW    = 55;
localparam int COPY_FAULT_EITHER = 49;
localparam int COPY_FAULT_OLD    = 35;
// verilog_format: on

typedef struct {
  longint                setup;
  longint                ready;
  logic [REG_ADDR_W-1:0] offset;
  logic [31:0]           value;
} relock_read_t;

// Episode being run
int relock_lane;
int relock_skew;
int relock_align;
int relock_verify_frame;
longint relock_first;
longint relock_first_cycle;
longint relock_candidate;
longint relock_verify;
longint relock_last;
bit relock_done;
bit relock_bad[longint];
bit relock_lost[longint];

// Prediction from the receiver rules
int relock_status[longint];
tb_lane_receiver relock_rx;
longint relock_fail_crossing;
int relock_fail_good;

// What was seen
relock_read_t relock_reads[$];
bit relock_pin_valid[longint];
lane_word_t relock_pin_word[longint];

function automatic longint relock_cycle(longint crossing);
  return relock_first_cycle + CROSSING_CYCLES * (crossing - relock_first);
endfunction

function automatic string relock_state_name(int state);
  case (state)
    LANE_HUNT:   return "HUNT";
    LANE_VERIFY: return "VERIFY";
    LANE_LOCKED: return "LOCKED";
    default:     return "invalid";
  endcase
endfunction

// ----------------------------------------------------------------------------
// Receiver of the specification at frame level
// ----------------------------------------------------------------------------
function automatic void relock_predict(int lock_bad, int bcn_limit);
  frame_outcome_t outcome;
  longint         from;
  longint         to;
  longint         start;
  int             delivered;

  relock_status.delete();
  relock_rx            = new();
  relock_fail_crossing = -1;
  relock_fail_good     = -1;
  from                 = relock_cycle(relock_first - RELOCK_BEFORE);
  to                   = relock_cycle(relock_last) + relock_align;
  for (longint at = from; at <= to; at++) begin

    // Frame ends, seen by a read in the same cycle
    for (longint n = relock_first - RELOCK_BEFORE; n <= relock_last + 2; n++) begin
      start = relock_cycle(n) + relock_skew;
      if (start + WORDS_PER_FRAME - 1 != at || relock_lost.exists(n)) continue;
      outcome = relock_rx.frame(n, start, at, relock_bad.exists(n), RELOCK_LOCK_GOOD, lock_bad);
      if (outcome == OUTCOME_FELL) begin
        relock_fail_crossing = n;
        relock_fail_good     = relock_rx.good;
      end
    end

    // Alignment read of the crossing whose horizon this is
    for (longint n = relock_first - RELOCK_BEFORE + 3; n <= relock_last; n++) begin
      if (relock_cycle(n) + relock_align - 4 != at) continue;
      delivered = relock_bad.exists(n) ? STATUS_CRC : STATUS_GOOD;
      relock_status[n] = relock_rx.read(n, relock_cycle(n) + relock_skew, at, relock_lost.exists(n),
                                        delivered, bcn_limit);
    end

    relock_rx.check_drop(at);
  end
endfunction

// ----------------------------------------------------------------------------
// Episode threads
// ----------------------------------------------------------------------------
// A request made at the falling edge is taken by the next crossing start
task automatic relock_wait_start(longint crossing);
  @(negedge clk_i);
  while (!(timing.phase == 0 && timing.crossings >= crossing)) @(negedge clk_i);
  if (timing.crossings != crossing) fail($sformatf("crossing %0d passed unseen", crossing));
endtask

task automatic relock_inject(bit loss_drop, int gap_after, int lock_bad, int bcn_limit);
  int    drop_frames;
  string cause;

  // Let the monitor see two whole frames before the first fault
  relock_wait_start(timing.crossings + 3);
  relock_first       = timing.crossings;
  relock_first_cycle = cycle + 1;
  drop_frames        = loss_drop ? RELOCK_LOSS_DROP : lock_bad;
  relock_bad.delete();
  relock_lost.delete();
  for (int i = 0; i < drop_frames; i++) begin
    if (loss_drop) relock_lost[relock_first+i] = 1;
    else relock_bad[relock_first+i] = 1;
  end
  if (loss_drop) phy.loss_frames[relock_lane] = drop_frames;
  else phy.crc_faults[relock_lane] = drop_frames;

  // Schedule of the verify fault and the lock, from the receiver rules
  relock_candidate = relock_first + drop_frames;
  relock_verify    = relock_candidate + relock_verify_frame;
  relock_bad[relock_verify] = 1;
  for (int i = 1; i <= gap_after; i++) relock_lost[relock_verify+i] = 1;
  relock_last = relock_verify + gap_after + RELOCK_LOCK_GOOD + RELOCK_AFTER;
  relock_predict(lock_bad, bcn_limit);
  cause = "CRC errors";
  if (loss_drop) cause = "lane loss";
  note($sformatf(
       "lane %0d: %s from crossing %0d (cycle %0d), candidate %0d, bad verify frame %0d, last %0d",
       relock_lane,
       cause,
       relock_first,
       relock_first_cycle,
       relock_candidate,
       relock_verify,
       relock_last
       ));

  relock_wait_start(relock_verify);
  if (phy.crc_faults[relock_lane] != 0 || phy.loss_frames[relock_lane] != 0)
    fail($sformatf(
         "lane %0d: drop faults not all sent before crossing %0d", relock_lane, relock_verify));
  phy.crc_faults[relock_lane] = 1;
  if (gap_after > 0) begin
    relock_wait_start(relock_verify + 1);
    phy.loss_frames[relock_lane] = gap_after;
  end

  // Until the output frame of the last crossing has left
  while (cycle <= relock_cycle(
      relock_last
  ) + relock_align + WORDS_PER_FRAME + LATENCY_LIMIT + CROSSING_CYCLES)
    @(negedge clk_i);
  relock_done = 1;
endtask

// Words at the pins of the lane, as present at each rising edge
task automatic relock_monitor();
  relock_pin_valid.delete();
  relock_pin_word.delete();
  while (!relock_done) begin
    @(negedge clk_i);
    if (link_valid_i[relock_lane]) begin
      relock_pin_valid[cycle] = 1;
      relock_pin_word[cycle]  = link_data_i[relock_lane];
    end
  end
endtask

// LANE_STATUS throughout, with a counter every fourth read
task automatic relock_poll();
  relock_read_t                  read;
  logic         [REG_ADDR_W-1:0] counters[3];
  int                            count;
  counters = '{LANE_UNLOCKED_OFS, LANE_CRC_OFS, LANE_BCN_OFS};
  count    = 0;
  relock_reads.delete();
  while (!relock_done) begin
    read.offset = (count % 4 == 3) ? counters[(count/4)%3] : LANE_STATUS_OFS;
    read.setup  = cycle_at($time);
    reg_read(lane_reg(relock_lane, read.offset), read.value);
    read.ready = cycle_at($time);
    relock_reads.push_back(read);
    count++;
  end
endtask

// Accepts whose three-crossing windows cover the episode
task automatic relock_accepts(int l1_latency);
  longint target;
  target = relock_first - 1;
  while (target <= relock_last) begin
    relock_wait_start(target + 1 + l1_latency);
    timing.accept_request = 1;
    target += 3;
  end
endtask

// ----------------------------------------------------------------------------
// Checks of one episode
// ----------------------------------------------------------------------------
// The frames at the pins must carry exactly the planned faults
function automatic void relock_check_pins();
  frame_t frame;
  int     words;
  int     bad_seen;
  longint first_word;
  longint at;
  int     index;
  bit     crc_bad;

  bad_seen   = 0;
  first_word = relock_cycle(relock_first - 2) + relock_skew;
  for (longint n = relock_first - 2; n <= relock_last; n++) begin
    words = 0;
    for (int word = 0; word < WORDS_PER_FRAME; word++) begin
      at = relock_cycle(n) + relock_skew + word;
      if (relock_pin_valid.exists(at)) begin
        frame[word] = relock_pin_word[at];
        words++;
      end
    end
    if (relock_lost.exists(n)) begin
      if (words != 0)
        fail($sformatf("lane %0d: %0d words of lost crossing %0d", relock_lane, words, n));
      continue;
    end
    if (words != WORDS_PER_FRAME) begin
      fail($sformatf("lane %0d: crossing %0d has %0d words at the pins", relock_lane, n, words));
      continue;
    end
    index = int'(n % SEQ_COUNT);
    if (timing.hist_crossing[index] != n) begin
      fail($sformatf("no label for crossing %0d", n));
      continue;
    end
    if ({frame[0][63:60], frame[1][63:60], frame[2][63:60]} != LINK_MARKER ||
        {frame[3][63:60], frame[4][63:60]} != 8'(timing.hist_bcn[index])) begin
      fail($sformatf("lane %0d: crossing %0d with a wrong marker or crossing number", relock_lane, n
           ));
    end
    crc_bad = link_crc(frame) !=
        {frame[5][63:60], frame[6][63:60], frame[7][63:60], frame[8][63:60]};
    if (crc_bad != relock_bad.exists(n)) begin
      fail($sformatf(
           "lane %0d: crossing %0d sent with CRC %s, planned %s",
           relock_lane,
           n,
           crc_bad ? "wrong" : "right",
           relock_bad.exists(
               n
           ) ? "wrong" : "right"
           ));
    end
    if (crc_bad) bad_seen++;
    if (crc_bad && n == relock_verify) begin
      note($sformatf(
           "lane %0d: pins carry the bad verify frame, crossing %0d, words at %0d to %0d",
           relock_lane,
           n,
           relock_cycle(
               n
           ) + relock_skew,
           relock_cycle(
               n
           ) + relock_skew + WORDS_PER_FRAME - 1
           ));
    end
  end

  // No other word in the span
  foreach (relock_pin_valid[c]) begin
    if (c < first_word || c > relock_cycle(relock_last) + relock_skew + WORDS_PER_FRAME - 1)
      continue;
    if ((c - first_word) % CROSSING_CYCLES >= WORDS_PER_FRAME || relock_lost.exists(
            relock_first - 2 + (c - first_word) / CROSSING_CYCLES
        )) begin
      fail($sformatf("lane %0d: stray word at cycle %0d", relock_lane, c));
    end
  end
  note($sformatf(
       "lane %0d: %0d frames with a CRC error at the pins, %0d planned",
       relock_lane,
       bad_seen,
       relock_bad.size()
       ));
  if (bad_seen != relock_bad.size()) fail("CRC errors at the pins differ from the plan");
endfunction

// The plan must put the fault on the intended verify frame and relock once
function automatic void relock_check_plan();
  int verify_phases;
  int hunt_phases;
  if (relock_rx.straddles != 0) fail($sformatf("%0d frames straddle a drop", relock_rx.straddles));
  if (relock_fail_crossing != relock_verify || relock_fail_good != relock_verify_frame) begin
    fail($sformatf(
         "lane %0d: verify failure predicted at crossing %0d with %0d good, planned %0d with %0d",
         relock_lane,
         relock_fail_crossing,
         relock_fail_good,
         relock_verify,
         relock_verify_frame
         ));
  end
  verify_phases = 0;
  hunt_phases   = 0;
  foreach (relock_rx.change_state[i]) begin
    if (relock_rx.change_state[i] == LANE_VERIFY) verify_phases++;
    if (relock_rx.change_state[i] == LANE_HUNT) hunt_phases++;
  end
  if (verify_phases != 2 || hunt_phases != 2 || relock_rx.state != LANE_LOCKED) begin
    fail($sformatf(
         "lane %0d: predicted %0d HUNT and %0d VERIFY entries, ending in %s",
         relock_lane,
         hunt_phases,
         verify_phases,
         relock_state_name(
             relock_rx.state
         )
         ));
  end
  for (int i = 0; i < relock_rx.change_cycle.size(); i++) begin
    note($sformatf(
         "lane %0d: %s after the word of cycle %0d",
         relock_lane,
         relock_state_name(
             relock_rx.change_state[i]
         ),
         relock_rx.change_cycle[i]
         ));
  end
endfunction

// Count of one lane counter over the predicted reads whose horizon passes the test
function automatic int relock_counted(int status, longint limit, bit horizon);
  int count;
  count = 0;
  foreach (relock_status[n]) begin
    if (relock_status[n] != status) continue;
    if (horizon && relock_cycle(n) + relock_align - 4 >= limit) continue;
    if (!horizon && relock_cycle(n) + relock_align + RELOCK_SLACK > limit) continue;
    count++;
  end
  return count;
endfunction

function automatic int relock_counter_status(logic [REG_ADDR_W-1:0] offset);
  case (offset)
    LANE_CRC_OFS:      return STATUS_CRC;
    LANE_BCN_OFS:      return STATUS_BCN;
    LANE_ALIGN_OFS:    return STATUS_ALIGN;
    LANE_UNLOCKED_OFS: return STATUS_UNLOCKED;
    default:           return -1;
  endcase
endfunction

// A LANE_STATUS read shows the state after a word from RELOCK_SLACK + 1 cycles
// before the setup phase to the PREADY cycle. A counter read counts every read
// decided RELOCK_SLACK cycles after word 0 left the aligner, and no read whose
// last word came after PREADY.
function automatic void relock_check_reads();
  int status;
  int low;
  int high;
  longint earliest;
  longint phase_start;
  longint phase_end;
  int found;

  foreach (relock_reads[i]) begin
    if (relock_reads[i].offset == LANE_STATUS_OFS) begin
      earliest = relock_reads[i].setup - 1 - RELOCK_SLACK;
      if (!relock_rx.held(earliest, relock_reads[i].ready, int'(relock_reads[i].value))) begin
        fail($sformatf(
             "lane %0d LANE_STATUS read in cycles %0d to %0d is %0d, expected %s to %s",
             relock_lane,
             relock_reads[i].setup,
             relock_reads[i].ready,
             relock_reads[i].value,
             relock_state_name(
                 relock_rx.state_at(earliest)
             ),
             relock_state_name(
                 relock_rx.state_at(relock_reads[i].ready)
             )
             ));
      end
    end else begin
      status = relock_counter_status(relock_reads[i].offset);
      low    = relock_counted(status, relock_reads[i].setup, 0);
      high   = relock_counted(status, relock_reads[i].ready, 1);
      if (relock_reads[i].value < low || relock_reads[i].value > high) begin
        fail($sformatf(
             "lane %0d counter %02x read in cycles %0d to %0d is %0d, expected %0d to %0d",
             relock_lane,
             relock_reads[i].offset,
             relock_reads[i].setup,
             relock_reads[i].ready,
             relock_reads[i].value,
             low,
             high
             ));
      end
    end
  end

  // Every long HUNT or VERIFY span needs a read that falls wholly inside it
  for (int i = 0; i + 1 < relock_rx.change_cycle.size(); i++) begin
    phase_start = relock_rx.change_cycle[i];
    phase_end   = relock_rx.change_cycle[i+1];
    found       = 0;
    foreach (relock_reads[r]) begin
      if (relock_reads[r].offset == LANE_STATUS_OFS &&
          relock_reads[r].setup - 1 - RELOCK_SLACK >= phase_start &&
          relock_reads[r].ready < phase_end)
        found++;
    end
    note($sformatf(
         "lane %0d: %s from cycle %0d to %0d, %0d LANE_STATUS reads inside it",
         relock_lane,
         relock_state_name(
             relock_rx.change_state[i]
         ),
         phase_start,
         phase_end,
         found
         ));
    if (phase_end - phase_start >= RELOCK_PINNED && found == 0) begin
      fail($sformatf(
           "lane %0d: no LANE_STATUS read inside the %s span of cycles %0d to %0d",
           relock_lane,
           relock_state_name(
               relock_rx.change_state[i]
           ),
           phase_start,
           phase_end
           ));
    end
  end
endfunction

// Failed-lane bit of every output frame of the episode
function automatic void relock_check_frames();
  int         index;
  int         found;
  bit         failed;
  out_frame_t frame;
  lane_mask_t mask;
  foreach (relock_status[n]) begin
    index = int'(n % SEQ_COUNT);
    found = gt.find_recent(timing.hist_bcn[index], timing.hist_orbit[index], frame);
    if (found != 1) begin
      fail($sformatf("%0d output frames for crossing %0d", found, n));
      continue;
    end
    mask   = gt.failed_lanes(frame);
    failed = mask[relock_lane];
    if (failed != (relock_status[n] != STATUS_GOOD)) begin
      fail($sformatf(
           "lane %0d %s in the frame of crossing %0d, status %0d expected",
           relock_lane,
           failed ? "failed" : "not failed",
           n,
           relock_status[n]
           ));
    end
  end
endfunction

// Exact counters once the lane is locked again
task automatic relock_check_counters();
  int unlocked;
  int no_fallback;
  unlocked = relock_counted(STATUS_UNLOCKED, cycle, 1);
  reg_expect(lane_reg(relock_lane, LANE_STATUS_OFS), 32'(LANE_LOCKED));
  reg_expect(lane_reg(relock_lane, LANE_CRC_OFS), 32'(relock_counted(STATUS_CRC, cycle, 1)));
  reg_expect(lane_reg(relock_lane, LANE_MARKER_OFS), 32'd0);
  reg_expect(lane_reg(relock_lane, LANE_BCN_OFS), 32'(relock_counted(STATUS_BCN, cycle, 1)));
  reg_expect(lane_reg(relock_lane, LANE_ALIGN_OFS), 32'(relock_counted(STATUS_ALIGN, cycle, 1)));
  reg_expect(lane_reg(relock_lane, LANE_UNLOCKED_OFS), 32'(unlocked));

  // Without the return to HUNT the lane would lock verify_frame + 1 frames earlier
  no_fallback = unlocked - relock_verify_frame - 1;
  note($sformatf(
       "lane %0d: counters CRC %0d, crossing-number %0d, unlocked %0d (%0d without the fall-back)",
       relock_lane,
       relock_counted(
           STATUS_CRC, cycle, 1
       ),
       relock_counted(
           STATUS_BCN, cycle, 1
       ),
       unlocked,
       no_fallback
       ));
endtask

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
task automatic relock_episode(int lane, bit loss_drop, int verify_frame, int gap_after);
  relock_lane         = lane;
  relock_skew         = phy.skew[lane];
  relock_align        = int'(timing.active.align_latency);
  relock_verify_frame = verify_frame;
  relock_done         = 0;
  relock_first_cycle  = 0;
  reg_expect(lane_reg(lane, LANE_STATUS_OFS), 32'(LANE_LOCKED));
  note($sformatf(
       "lane %0d at skew %0d: bad verify frame %0d of %0d",
       lane,
       relock_skew,
       verify_frame,
       RELOCK_LOCK_GOOD - 1
       ));
  fork
    relock_inject(loss_drop, gap_after, LOCK_BAD_RESET, BCN_ERR_LIMIT_RESET);
    relock_monitor();
    begin
      while (relock_first_cycle == 0) @(negedge clk_i);
      relock_poll();
    end
    begin
      while (relock_first_cycle == 0) @(negedge clk_i);
      relock_accepts(L1_LATENCY_MIN);
    end
  join
  relock_check_plan();
  relock_check_pins();
  relock_check_reads();
  relock_check_frames();
  relock_check_counters();
endtask

task automatic test_relock_verify();
  phy.random_skews();
  phy.skew[1] = 16;
  phy.skew[4] = 0;
  phy.skew[6] = 9;
  reg_write(L1_LATENCY_ADDR, L1_LATENCY_MIN);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  write_trig(0);
  start_crossings(64);

  // Lanes lock at the reset LOCK_GOOD first, because a lane still verifying
  // at the copy that changes it may count to either value
  check_lanes_locked();
  reg_write(LOCK_GOOD_ADDR, RELOCK_LOCK_GOOD);
  start_run();
  check_lanes_locked();
  check_lane_counters_zero();
  ro.ready_percent = 100;

  // Fault on the frame that would complete the lock, on the first verify
  // frame, and after a drop by lane loss with a gap that holds HUNT
  relock_episode(1, 0, RELOCK_LOCK_GOOD - 1, 0);
  relock_episode(4, 0, 1, 0);
  relock_episode(6, 1, RELOCK_LOCK_GOOD / 2, 9);

  drain_readout();
  check_readout_counters(0);
  check_lanes_locked();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (lane inside {1, 4, 6}) continue;
    if (gt.fail_frames[lane] != 0)
      fail($sformatf("lane %0d failed in %0d frames", lane, gt.fail_frames[lane]));
    check_lane_clean(lane);
  end
  stop_run();
  relock_copy();
endtask

// ----------------------------------------------------------------------------
// LOCK_GOOD copied while lanes verify
// ----------------------------------------------------------------------------
// In IDLE, three lanes drop lock by LOCK_BAD CRC errors and verify with LOCK_GOOD
// 12 when LOCK_GOOD 15 is copied. The twelfth good frame of one lane ends after
// the frames of the crossings in flight at the copy, of one among them and of one
// before them, so the first must lock on its 15th frame, the second on either and
// the third on its 12th. Each drop reads unlocked from its third bad frame on,
// and so do the crossings received before the lock and read after it.
task automatic relock_fault(int lane, longint crossing);
  relock_wait_start(crossing);
  phy.crc_faults[lane] = LOCK_BAD_RESET;
endtask

// Crossings whose frames complete before a lock and whose reads come after it
function automatic int relock_prelock(int lane);
  int reads;
  reads = (int'(timing.active.align_latency) - 12 - phy.skew[lane]) / CROSSING_CYCLES;
  if (reads < 0) return 0;
  return (reads > PRELOCK_READS) ? PRELOCK_READS : reads;
endfunction

task automatic relock_copy();
  longint first;
  logic [31:0] value;
  int unlocked_old;
  int unlocked_new;
  int crc_errors;

  // The write keeps clear of the boundary by more than the model's APB window,
  // so the copy after it is the next one
  wait_boundary();
  first = timing.crossings;
  wait_crossings(10);
  reg_write(LOCK_GOOD_ADDR, COPY_LOCK_GOOD);
  note($sformatf(
       "LOCK_GOOD %0d written after the boundary of crossing %0d, copy at crossing %0d",
       COPY_LOCK_GOOD,
       first,
       first + timing.orbit_length
       ));
  relock_fault(COPY_LANE_OLD, first + COPY_FAULT_OLD);
  relock_fault(COPY_LANE_EITHER, first + COPY_FAULT_EITHER);
  relock_fault(COPY_LANE_NEW, first + COPY_FAULT_NEW);

  // Just after the copy only the lane with the late frame is surely verifying
  relock_wait_start(first + timing.orbit_length + 2);
  reg_expect(lane_reg(COPY_LANE_NEW, LANE_STATUS_OFS), 32'(LANE_VERIFY));
  reg_expect(lane_reg(COPY_LANE_OLD, LANE_STATUS_OFS), 32'(LANE_LOCKED));
  reg_read(lane_reg(COPY_LANE_EITHER, LANE_STATUS_OFS), value);
  note($sformatf(
       "lane %0d reads %s after the copy", COPY_LANE_EITHER, relock_state_name(int'(value))));
  if (!(value inside {LANE_VERIFY, LANE_LOCKED}))
    fail($sformatf("lane %0d reads state %0d after the copy", COPY_LANE_EITHER, value));

  relock_wait_start(first + COPY_FAULT_NEW + COPY_LOCK_GOOD + RELOCK_AFTER);
  check_lanes_locked();
  reg_expect(lane_reg(COPY_LANE_OLD, LANE_UNLOCKED_OFS),
             32'(RELOCK_LOCK_GOOD + relock_prelock(COPY_LANE_OLD)));
  reg_expect(lane_reg(COPY_LANE_NEW, LANE_UNLOCKED_OFS),
             32'(COPY_LOCK_GOOD + relock_prelock(COPY_LANE_NEW)));
  unlocked_old = RELOCK_LOCK_GOOD + relock_prelock(COPY_LANE_EITHER);
  unlocked_new = COPY_LOCK_GOOD + relock_prelock(COPY_LANE_EITHER);
  reg_read(lane_reg(COPY_LANE_EITHER, LANE_UNLOCKED_OFS), value);
  note($sformatf("lane %0d counted %0d unlocked crossings", COPY_LANE_EITHER, value));
  if (!(int'(value) inside {unlocked_old, unlocked_new}))
    fail($sformatf(
         "lane %0d counted %0d unlocked crossings, expected %0d or %0d",
         COPY_LANE_EITHER,
         value,
         unlocked_old,
         unlocked_new
         ));

  // A bad frame counts as a CRC error only if the drop is not yet seen at its read
  foreach (phy.crc_faults[lane]) begin
    if (!(lane inside {COPY_LANE_OLD, COPY_LANE_EITHER, COPY_LANE_NEW})) continue;
    crc_errors = 0;
    for (int k = 0; k < LOCK_BAD_RESET - 1; k++) begin
      if (CROSSING_CYCLES * k + int'(timing.active.align_latency) - 4 <
          CROSSING_CYCLES * (LOCK_BAD_RESET - 1) + phy.skew[lane] + WORDS_PER_FRAME - 1)
        crc_errors++;
    end
    reg_expect(lane_reg(lane, LANE_CRC_OFS), 32'(crc_errors));
  end
endtask

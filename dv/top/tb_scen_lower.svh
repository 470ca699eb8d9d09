// ============================================================================
// tb_scen_lower.svh : LOCK_GOOD lowered while lanes verify
// ============================================================================

localparam int LOWER_OLD_GOOD    = 15;
localparam int LOWER_NEW_GOOD    = 5;
localparam int LOWER_MAX_LANES   = 8;
localparam int LOWER_AFTER       = 6;
localparam int LOWER_READ_CYCLES = 30;

// The first frame that a receiver judges with copied lock settings ends from
// 100 cycles before the orbit boundary of the copy to 33 cycles after it
localparam int LOWER_COPY_EARLY = 100;
localparam int LOWER_COPY_LATE  = 33;

// Episode
int           lower_lanes;
int           lower_lane         [LOWER_MAX_LANES];
int           lower_skew         [LOWER_MAX_LANES];
int           lower_lead         [LOWER_MAX_LANES];
longint       lower_copy;
longint       lower_ref;
longint       lower_ref_cycle;
longint       lower_last;
int           lower_align;
bit           lower_done;

// Lock frames that the copy window allows, per lane, and those that the
// failed-lane bits and counters showed
longint       lower_locks        [LOWER_MAX_LANES][$];
longint       lower_matched      [LOWER_MAX_LANES][$];

// What was seen
relock_read_t lower_reads        [$];
int           lower_read_index   [$];
bit           lower_pin_valid    [LOWER_MAX_LANES][longint];
lane_word_t   lower_pin_word     [LOWER_MAX_LANES][longint];

// ----------------------------------------------------------------------------
// Receiver of the specification at frame level
// ----------------------------------------------------------------------------
function automatic longint lower_cycle(longint crossing);
  return lower_ref_cycle + CROSSING_CYCLES * (crossing - lower_ref);
endfunction

function automatic longint lower_end(int index, longint crossing);
  return lower_cycle(crossing) + lower_skew[index] + WORDS_PER_FRAME - 1;
endfunction

function automatic longint lower_fault(int index);
  return lower_copy - lower_lead[index];
endfunction

// LOCK_BAD frames with a CRC error drop the lock, and the next frame is the candidate
function automatic longint lower_candidate(int index);
  return lower_fault(index) + LOCK_BAD_RESET;
endfunction

function automatic bit lower_in_window(int index, longint crossing);
  longint boundary;
  boundary = lower_cycle(lower_copy);
  return lower_end(index, crossing) >= boundary - LOWER_COPY_EARLY &&
         lower_end(index, crossing) <= boundary + LOWER_COPY_LATE;
endfunction

// Frame that locks when frames from switch_frame on are judged with the new value
function automatic longint lower_lock(int index, longint switch_frame);
  longint candidate;
  int     needed;
  candidate = lower_candidate(index);
  for (longint n = candidate; n < candidate + LOWER_OLD_GOOD; n++) begin
    needed = (n < switch_frame) ? LOWER_OLD_GOOD : LOWER_NEW_GOOD;
    if (n - candidate + 1 >= needed) return n;
  end
  return candidate + LOWER_OLD_GOOD - 1;
endfunction

function automatic int lower_count(int index, longint frame);
  return int'(frame - lower_candidate(index) + 1);
endfunction

// State after the word presented in cycle at, for the history that locks on frame lock
function automatic int lower_state(int index, longint lock, longint at);
  if (at < lower_end(index, lower_fault(index) + LOCK_BAD_RESET - 1)) return LANE_LOCKED;
  if (at < lower_end(index, lower_candidate(index))) return LANE_HUNT;
  if (at < lower_end(index, lock)) return LANE_VERIFY;
  return LANE_LOCKED;
endfunction

// Lane status of a crossing, from the state at its read
function automatic int lower_status(int index, longint lock, longint crossing);
  longint horizon;
  horizon = lower_cycle(crossing) + lower_align - 4;
  case (lower_state(index, lock, horizon))
    LANE_LOCKED: begin
      if (horizon < lower_end(index, lock))
        return (crossing >= lower_fault(index)) ? STATUS_CRC : STATUS_GOOD;
      return (crossing >= lock) ? STATUS_GOOD : STATUS_UNLOCKED;
    end
    default: return STATUS_UNLOCKED;
  endcase
endfunction

function automatic int lower_counted(int index, longint lock, int status);
  int count;
  count = 0;
  for (longint n = lower_fault(index) - 2; n <= lower_last; n++)
    if (lower_status(index, lock, n) == status) count++;
  return count;
endfunction

function automatic void lower_predict();
  longint lock;
  bit     known;
  for (int index = 0; index < lower_lanes; index++) begin
    lower_locks[index].delete();
    for (longint n = lower_copy - 20; n <= lower_copy + 10; n++) begin
      if (!lower_in_window(index, n)) continue;
      lock  = lower_lock(index, n);
      known = 0;
      for (int k = 0; k < lower_locks[index].size(); k++)
        if (lower_locks[index][k] == lock) known = 1;
      if (!known) lower_locks[index].push_back(lock);
    end
  end
endfunction

// The allowed histories are VERIFY together up to the earliest lock
function automatic longint lower_first_lock(int index);
  longint first;
  first = lower_candidate(index) + LOWER_OLD_GOOD;
  for (int k = 0; k < lower_locks[index].size(); k++)
    if (lower_locks[index][k] < first) first = lower_locks[index][k];
  return first;
endfunction

function automatic bit lower_is_episode_lane(int lane);
  for (int index = 0; index < lower_lanes; index++) if (lower_lane[index] == lane) return 1;
  return 0;
endfunction

// ----------------------------------------------------------------------------
// Plan
// ----------------------------------------------------------------------------
// A receiver that locks only when the count equals LOCK_GOOD never locks a lane
// whose count has passed the new value. Each switch cycle shared by all lanes
// must leave at least one lane that takes the new value with its count above it.
function automatic void lower_check_plan();
  longint boundary;
  longint switch_frame;
  longint lock;
  int     below;
  int     covered;
  int     checked;
  bit     legal;
  bit     lowered;

  boundary = lower_cycle(lower_copy);
  below    = lower_lanes - 1;
  for (int index = 0; index < lower_lanes; index++) begin
    note($sformatf("lane %0d at skew %0d: CRC errors from crossing %0d, candidate %0d, allowed lock frames %p",
                   lower_lane[index], lower_skew[index], lower_fault(index),
                   lower_candidate(index), lower_locks[index]));
    if (lower_locks[index].size() == 0) fail($sformatf("lane %0d has no allowed lock", index));
  end

  // The normal lane verifies at the boundary and locks on the LOCK_GOOD-th frame
  if (lower_locks[below].size() != 1 ||
      lower_count(below, lower_locks[below][0]) != LOWER_NEW_GOOD ||
      lower_end(below, lower_candidate(below)) > boundary)
    fail($sformatf("lane %0d is not a lane below the new LOCK_GOOD", lower_lane[below]));

  checked = 0;
  covered = 0;
  for (longint at = boundary - LOWER_COPY_EARLY; at <= boundary + LOWER_COPY_LATE; at++) begin
    legal   = 1;
    lowered = 0;
    for (int index = 0; index < lower_lanes; index++) begin
      switch_frame = lower_copy - 20;
      while (lower_end(index, switch_frame) < at) switch_frame++;
      if (!lower_in_window(index, switch_frame)) legal = 0;
      lock = lower_lock(index, switch_frame);
      if (lock >= switch_frame && lower_count(index, lock) > LOWER_NEW_GOOD) lowered = 1;
    end
    if (!legal) continue;
    checked++;
    if (lowered) covered++;
    else fail($sformatf("switch at cycle %0d locks no lane above the new LOCK_GOOD", at));
  end
  note($sformatf("%0d of %0d common switch cycles lock a lane above the new LOCK_GOOD",
                 covered, checked));
  if (checked == 0) fail("no common switch cycle in the copy window");
endfunction

// ----------------------------------------------------------------------------
// Threads
// ----------------------------------------------------------------------------
task automatic lower_inject();
  for (int index = 0; index < lower_lanes; index++) begin
    relock_wait_start(lower_fault(index));
    if (index == 0) begin
      lower_ref       = lower_fault(index);
      lower_ref_cycle = cycle + 1;
      lower_predict();
    end
    phy.crc_faults[lower_lane[index]] = LOCK_BAD_RESET;
  end
  while (cycle <= lower_cycle(lower_last) + lower_align + WORDS_PER_FRAME + LATENCY_LIMIT +
         CROSSING_CYCLES)
    @(negedge clk_i);
  lower_done = 1;
endtask

task automatic lower_monitor();
  for (int index = 0; index < lower_lanes; index++) begin
    lower_pin_valid[index].delete();
    lower_pin_word[index].delete();
  end
  while (!lower_done) begin
    @(negedge clk_i);
    for (int index = 0; index < lower_lanes; index++) begin
      if (link_valid_i[lower_lane[index]]) begin
        lower_pin_valid[index][cycle] = 1;
        lower_pin_word[index][cycle]  = link_data_i[lower_lane[index]];
      end
    end
  end
endtask

// LANE_STATUS of each lane in turn. A read of about 26 cycles fits the VERIFY
// span that every history of a lane shares only if it starts just after the
// candidate, so the poll waits for that cycle once per lane.
task automatic lower_poll();
  relock_read_t read;
  int           index;
  int           turn;
  bit           served [LOWER_MAX_LANES];
  longint       target;
  turn = 0;
  foreach (served[i]) served[i] = 0;
  lower_reads.delete();
  lower_read_index.delete();
  while (lower_ref_cycle == 0) @(negedge clk_i);
  while (!lower_done) begin
    index = turn % lower_lanes;
    for (int i = 0; i < lower_lanes; i++) begin
      target = lower_end(i, lower_candidate(i)) + RELOCK_SLACK + 1;
      if (served[i] || cycle + LOWER_READ_CYCLES < target) continue;
      while (cycle_at($time) < target) @(negedge clk_i);
      served[i] = 1;
      index     = i;
      break;
    end
    read.offset = LANE_STATUS_OFS;
    read.setup  = cycle_at($time);
    reg_read(lane_reg(lower_lane[index], LANE_STATUS_OFS), read.value);
    read.ready = cycle_at($time);
    lower_reads.push_back(read);
    lower_read_index.push_back(index);
    turn++;
  end
endtask

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
function automatic void lower_check_pins();
  frame_t frame;
  int     words;
  int     index_seq;
  bit     crc_bad;
  bit     planned;
  longint start;
  for (int index = 0; index < lower_lanes; index++) begin
    for (longint n = lower_fault(index) - 2; n <= lower_last; n++) begin
      start = lower_cycle(n) + lower_skew[index];
      words = 0;
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        if (lower_pin_valid[index].exists(start + w)) begin
          frame[w] = lower_pin_word[index][start+w];
          words++;
        end
      end
      if (words != WORDS_PER_FRAME) begin
        fail($sformatf("lane %0d: crossing %0d has %0d words at the pins", lower_lane[index], n,
                       words));
        continue;
      end
      index_seq = int'(n % SEQ_COUNT);
      if ({frame[0][63:60], frame[1][63:60], frame[2][63:60]} != LINK_MARKER ||
          {frame[3][63:60], frame[4][63:60]} != 8'(timing.hist_bcn[index_seq])) begin
        fail($sformatf("lane %0d: crossing %0d with a wrong marker or crossing number",
                       lower_lane[index], n));
      end
      crc_bad = link_crc(frame) !=
          {frame[5][63:60], frame[6][63:60], frame[7][63:60], frame[8][63:60]};
      planned = n >= lower_fault(index) && n < lower_candidate(index);
      if (crc_bad != planned) begin
        fail($sformatf("lane %0d: crossing %0d sent with CRC %s, planned %s", lower_lane[index],
                       n, crc_bad ? "wrong" : "right", planned ? "wrong" : "right"));
      end
    end
  end
endfunction

// A read shows the state after a word from RELOCK_SLACK + 1 cycles before the
// setup phase to the PREADY cycle, in one of the allowed histories
function automatic void lower_check_reads();
  int     index;
  bit     allowed;
  int     spanned [LOWER_MAX_LANES];
  longint locks  [$];
  longint first_lock;
  foreach (spanned[i]) spanned[i] = 0;
  foreach (lower_reads[r]) begin
    index   = lower_read_index[r];
    locks   = lower_locks[index];
    allowed = 0;
    foreach (locks[k]) begin
      for (longint at = lower_reads[r].setup - 1 - RELOCK_SLACK; at <= lower_reads[r].ready; at++)
        if (lower_state(index, locks[k], at) == int'(lower_reads[r].value)) allowed = 1;
    end
    if (!allowed) begin
      fail($sformatf("lane %0d LANE_STATUS read in cycles %0d to %0d is %0d, no allowed history holds it",
                     lower_lane[index], lower_reads[r].setup, lower_reads[r].ready,
                     lower_reads[r].value));
    end
    first_lock = lower_first_lock(index);
    if (lower_reads[r].setup - 1 - RELOCK_SLACK >= lower_end(index, lower_candidate(index)) &&
        lower_reads[r].ready < lower_end(index, first_lock))
      spanned[index]++;
  end
  for (int i = 0; i < lower_lanes; i++) begin
    note($sformatf("lane %0d: %0d LANE_STATUS reads inside the VERIFY span of every history",
                   lower_lane[i], spanned[i]));
    if (spanned[i] == 0)
      fail($sformatf("lane %0d: no LANE_STATUS read inside its VERIFY span", lower_lane[i]));
  end
endfunction

// Failed-lane bit of every output frame of the episode, against one lock frame
function automatic void lower_check_frames(int index, ref longint consistent[$]);
  int         seq;
  int         found;
  bit         failed   [longint];
  bit         agrees;
  out_frame_t frame;
  lane_mask_t mask;
  longint     locks    [$];
  locks = lower_locks[index];
  consistent.delete();
  for (longint n = lower_fault(index) - 2; n <= lower_last; n++) begin
    seq   = int'(n % SEQ_COUNT);
    found = gt.find_recent(timing.hist_bcn[seq], timing.hist_orbit[seq], frame);
    if (found > 0) begin
      mask      = gt.failed_lanes(frame);
      failed[n] = mask[lower_lane[index]];
    end
    if (found != 1) fail($sformatf("%0d output frames for crossing %0d", found, n));
  end
  foreach (locks[k]) begin
    agrees = 1;
    foreach (failed[n])
      if (failed[n] != (lower_status(index, locks[k], n) != STATUS_GOOD)) agrees = 0;
    if (agrees) consistent.push_back(locks[k]);
  end
endfunction

// Exact counters of one allowed history that the output frames agree with
task automatic lower_check_lane(int index);
  longint      consistent[$];
  logic [31:0] crc;
  logic [31:0] bcn;
  logic [31:0] unlocked;
  int          lane;
  bit          matched;
  lane = lower_lane[index];
  lower_matched[index].delete();
  lower_check_frames(index, consistent);
  note($sformatf("lane %0d: failed-lane bits agree with lock frames %p", lane, consistent));
  if (consistent.size() == 0) begin
    fail($sformatf("lane %0d: failed-lane bits agree with no allowed lock frame", lane));
    return;
  end
  reg_read(lane_reg(lane, LANE_CRC_OFS), crc);
  reg_read(lane_reg(lane, LANE_BCN_OFS), bcn);
  reg_read(lane_reg(lane, LANE_UNLOCKED_OFS), unlocked);
  reg_expect(lane_reg(lane, LANE_MARKER_OFS), 32'd0);
  reg_expect(lane_reg(lane, LANE_ALIGN_OFS), 32'd0);
  matched = 0;
  foreach (consistent[k]) begin
    if (int'(crc) == lower_counted(index, consistent[k], STATUS_CRC) &&
        int'(bcn) == lower_counted(index, consistent[k], STATUS_BCN) &&
        int'(unlocked) == lower_counted(index, consistent[k], STATUS_UNLOCKED)) begin
      matched = 1;
      lower_matched[index].push_back(consistent[k]);
      note($sformatf("lane %0d: locked on crossing %0d, good frame %0d, counters CRC %0d, crossing-number %0d, unlocked %0d",
                     lane, consistent[k], lower_count(index, consistent[k]), crc, bcn, unlocked));
    end
  end
  if (!matched) begin
    fail($sformatf("lane %0d: counters CRC %0d, crossing-number %0d, unlocked %0d fit no lock frame of %p",
                   lane, crc, bcn, unlocked, consistent));
  end
endtask


// ----------------------------------------------------------------------------
// Counts below, at and above the new value
// ----------------------------------------------------------------------------
function automatic int lower_count_before(int index, longint at);
  int count;
  count = 0;
  for (longint n = lower_candidate(index); lower_end(index, n) < at; n++) count++;
  return count;
endfunction

function automatic int lower_class(int count);
  if (count < LOWER_NEW_GOOD) return 0;
  if (count == LOWER_NEW_GOOD) return 1;
  return 2;
endfunction

function automatic string lower_class_name(int count_class);
  case (count_class)
    0:       return "below";
    1:       return "at";
    default: return "above";
  endcase
endfunction

// A lane that takes the new value at the next copy instead locks on the frame
// below, which must lie outside its own allowed set so that the lane fails alone
function automatic longint lower_late_lock(int index);
  longint next_boundary;
  longint switch_frame;
  next_boundary = lower_cycle(lower_copy + timing.orbit_length);
  switch_frame  = lower_copy;
  while (lower_end(index, switch_frame) < next_boundary - LOWER_COPY_EARLY) switch_frame++;
  return lower_lock(index, switch_frame);
endfunction

function automatic void lower_check_counts_plan();
  longint boundary;
  longint late;
  int     count;
  int     planned [3];
  boundary = lower_cycle(lower_copy);
  foreach (planned[i]) planned[i] = 0;
  for (int index = 0; index < lower_lanes; index++) begin
    count = lower_count_before(index, boundary);
    late  = lower_late_lock(index);
    planned[lower_class(count)]++;
    note($sformatf("lane %0d at skew %0d: candidate %0d, count %0d at the boundary (%s), allowed lock frames %p, lock frame if one copy late %0d",
                   lower_lane[index], lower_skew[index], lower_candidate(index), count,
                   lower_class_name(lower_class(count)), lower_locks[index], late));
    if (lower_locks[index].size() == 0)
      fail($sformatf("lane %0d has no allowed lock", lower_lane[index]));
    foreach (lower_locks[index][k]) begin
      if (lower_locks[index][k] == late)
        fail($sformatf("lane %0d: lock frame %0d of a switch one copy late is also allowed",
                       lower_lane[index], late));
    end
  end
  foreach (planned[i]) begin
    if (planned[i] == 0)
      fail($sformatf("no lane has a count %s LOCK_GOOD %0d at the boundary", lower_class_name(i),
                     LOWER_NEW_GOOD));
  end
endfunction

// Where each lane took the new value, from its lock frame alone. Each count
// class must be shown by at least one lane whose lock frame is decided.
function automatic void lower_check_counts_seen();
  longint boundary;
  longint lock;
  int     good;
  int     seen [3];
  boundary = lower_cycle(lower_copy);
  foreach (seen[i]) seen[i] = 0;
  for (int index = 0; index < lower_lanes; index++) begin
    if (lower_matched[index].size() != 1) begin
      note($sformatf("lane %0d: lock frame not decided, %p", lower_lane[index],
                     lower_matched[index]));
      continue;
    end
    lock = lower_matched[index][0];
    good = lower_count(index, lock);
    if (good == LOWER_NEW_GOOD) begin
      seen[0]++;
      note($sformatf("lane %0d: new value taken by crossing %0d, whose frame ends %0d cycles from the boundary, with a count below %0d",
                     lower_lane[index], lock, lower_end(index, lock) - boundary, LOWER_NEW_GOOD));
    end else if (good > LOWER_NEW_GOOD && good < LOWER_OLD_GOOD) begin
      seen[lower_class(good-1)]++;
      note($sformatf("lane %0d: new value taken from crossing %0d, whose frame ends %0d cycles from the boundary, with a count of %0d (%s)",
                     lower_lane[index], lock, lower_end(index, lock) - boundary, good - 1,
                     lower_class_name(lower_class(good - 1))));
    end else begin
      note($sformatf("lane %0d: locked on good frame %0d under the old value", lower_lane[index],
                     good));
    end
  end
  foreach (seen[i]) begin
    if (seen[i] == 0)
      fail($sformatf("no lane took the new value with a count %s LOCK_GOOD %0d",
                     lower_class_name(i), LOWER_NEW_GOOD));
  end
endfunction

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
function automatic void lower_plan_lane(int index, int lane, int skew, int lead);
  lower_lane[index] = lane;
  lower_skew[index] = skew;
  lower_lead[index] = lead;
  lower_lanes       = index + 1;
endfunction

// Lanes lock under LOCK_GOOD 15 first, and the run around it clears the counters
task automatic lower_prepare();
  phy.random_skews();
  for (int index = 0; index < lower_lanes; index++) phy.skew[lower_lane[index]] = lower_skew[index];
  write_trig(0);
  start_crossings(64);
  check_lanes_locked();
  reg_write(LOCK_GOOD_ADDR, LOWER_OLD_GOOD);
  start_run();
  check_lanes_locked();
  check_lane_counters_zero();
  stop_run();
endtask

task automatic lower_episode(bit counts);
  longint first;

  // The write keeps clear of the boundary by more than the model's APB window,
  // so the copy after it is the next one
  wait_boundary();
  first = timing.crossings;
  wait_crossings(10);
  reg_write(LOCK_GOOD_ADDR, LOWER_NEW_GOOD);
  lower_copy  = first - 1 + timing.orbit_length;
  lower_last  = lower_copy + LOWER_NEW_GOOD + LOWER_AFTER;
  lower_align = int'(timing.active.align_latency);
  lower_done  = 0;
  lower_ref_cycle = 0;
  note($sformatf("LOCK_GOOD %0d written after the boundary of crossing %0d, copy at crossing %0d",
                 LOWER_NEW_GOOD, first - 1, lower_copy));
  fork
    lower_inject();
    lower_monitor();
    lower_poll();
  join

  if (timing.hist_crossing[lower_copy%SEQ_COUNT] != lower_copy ||
      timing.hist_bcn[lower_copy%SEQ_COUNT] != 0)
    fail($sformatf("crossing %0d is not the orbit boundary of the copy", lower_copy));
  if (counts) lower_check_counts_plan();
  else lower_check_plan();
  lower_check_pins();
  lower_check_reads();
  check_lanes_locked();
  for (int index = 0; index < lower_lanes; index++) lower_check_lane(index);
  if (counts) lower_check_counts_seen();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (lower_is_episode_lane(lane)) continue;
    if (gt.fail_frames[lane] != 0)
      fail($sformatf("lane %0d failed in %0d frames", lane, gt.fail_frames[lane]));
    check_lane_clean(lane);
  end
endtask

// In IDLE four lanes drop lock by LOCK_BAD CRC errors and verify with LOCK_GOOD
// 15 when LOCK_GOOD 5 is copied. Lane 1 has counted five good frames when the
// copy window opens, lane 3 reaches five inside it and lane 5 on the last frame
// before the boundary, so between them every switch cycle finds a lane whose
// count has passed the new value. Lane 6 has counted one frame at the boundary
// and locks on its fifth.
task automatic test_relock_lower();
  lower_plan_lane(0, 1, 16, 21);
  lower_plan_lane(1, 3, 8, 15);
  lower_plan_lane(2, 5, 0, 8);
  lower_plan_lane(3, 6, 0, 4);
  lower_prepare();
  lower_episode(0);
endtask

// Counts of 10, 8, 5 and 2 good frames at the boundary. The frames of skews 0
// and 9 end one cycle before the boundary and eight after it, and those of skew
// 8 two before and seven after, so the lanes do not straddle the switch cycle
// that relock_lower showed. Every lane's lock under the old value ends after
// the copy window, so a lane that takes the new value late fails on its own.
task automatic test_relock_lower_counts();
  lower_plan_lane(0, 7, 8, 14);
  lower_plan_lane(1, 2, 0, 11);
  lower_plan_lane(2, 4, 9, 9);
  lower_plan_lane(3, 1, 0, 5);
  lower_prepare();
  lower_episode(1);
endtask

// ============================================================================
// tb_scen_relock_limit.svh : mid-run relock at small lock limits
// ============================================================================

// verilog_format: off
localparam int EPISODE_ORBIT       = 64;
localparam int EPISODE_BEFORE      = 6;
localparam int EPISODE_WARMUP      = 3;
localparam int EPISODE_AFTER       = 8;
localparam int EPISODE_WATCH_LOSS  = 14;
localparam int EPISODE_SPAN_MIN    = 90;
localparam int EPISODE_SLACK       = 4;
localparam int EPISODE_NUM_SKEWS   = 17;
localparam int EPISODE_COUNT       = 2;
localparam int EPISODE_MAX_LIMIT   = 2;
localparam int EPISODE_LOSSES      = NUM_LANES / EPISODE_COUNT;
localparam int EPISODE_SETTINGS    = 8;
localparam int EPISODE_VERIFY_GAP  = 8;
localparam int EPISODE_SKIP_WORD   = 3;
localparam int EPISODE_PRELOCK_MIN = 30;

localparam int DROP_BETWEEN   = 0;
localparam int DROP_CANDIDATE = 1;
localparam int DROP_SKIP      = 2;
localparam int DROP_KINDS     = 3;

localparam int FAULT_CRC    = 0;
localparam int FAULT_LOSS   = 1;
localparam int FAULT_MARKER = 2;
localparam int FAULT_KINDS  = 3;

// Expected lane counters, in register order from LANE_CRC
localparam int COUNTER_CRC      = 0;
localparam int COUNTER_MARKER   = 1;
localparam int COUNTER_BCN      = 2;
localparam int COUNTER_ALIGN    = 3;
localparam int COUNTER_UNLOCKED = 4;
localparam int NUM_COUNTERS     = 5;
// verilog_format: on

int episode_latencies[2];
int episode_lock_goods[2] = '{1, 3};

// verilog_format: off
// Settings and plan of the episode being run
int     episode_align;
int     episode_lock_good;
int     episode_lock_bad;
int     episode_limit;
longint episode_first;
longint episode_first_cycle;
longint episode_last;
int     episode_watch;
bit     episode_done;
int     episode_kind      [NUM_LANES];
int     episode_length    [NUM_LANES];
int     episode_skew_old  [NUM_LANES];
int     episode_skew_new  [NUM_LANES];
longint episode_gap_first [NUM_LANES];
int     episode_gap_length[NUM_LANES];
longint episode_lock_plan [NUM_LANES];
int     episode_drop_word [NUM_LANES];

// Draws kept across settings
int     episode_skew_pool [2][$];
int     episode_bad_kind  [NUM_LANES];

// Prediction, statuses keyed by crossing * 64 + lane
int     episode_status    [longint];
tb_lane_receiver episode_rx[NUM_LANES];
int     episode_plan_faults;
longint episode_expected  [NUM_LANES][NUM_COUNTERS];

// What was seen and covered
relock_read_t episode_reads[$];
bit     episode_skew_seen [2][EPISODE_NUM_SKEWS];
int     episode_prelock_seen[EPISODE_MAX_LIMIT][PRELOCK_READS+1];
int     episode_drop_seen [DROP_KINDS];
int     episode_verify_reads;
longint episode_relocks;
longint episode_frames_checked;
// verilog_format: on

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit relock_limit_test_cycles(string name, output longint cycles);
  case (name)
    "relock_limit": cycles = 200000;
    default: begin
      cycles = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

task automatic run_relock_limit_test(string name, output bit found);
  found = 1;
  case (name)
    "relock_limit": test_relock_limit();
    default:        found = 0;
  endcase
endtask

// ----------------------------------------------------------------------------
// Frames of the plan
// ----------------------------------------------------------------------------
function automatic longint episode_key(longint crossing, int lane);
  return crossing * 64 + lane;
endfunction

function automatic longint episode_cycle(longint crossing);
  return episode_first_cycle + CROSSING_CYCLES * (crossing - episode_first);
endfunction

function automatic bit episode_faulted(int lane, longint crossing);
  return crossing >= episode_first && crossing < episode_first + episode_length[lane];
endfunction

function automatic bit episode_lost(int lane, longint crossing);
  if (crossing >= episode_gap_first[lane] &&
      crossing < episode_gap_first[lane] + episode_gap_length[lane])
    return 1;
  return episode_kind[lane] == FAULT_LOSS && episode_faulted(lane, crossing);
endfunction

function automatic bit episode_bad(int lane, longint crossing);
  return episode_kind[lane] != FAULT_LOSS && episode_faulted(lane, crossing);
endfunction

// Cycle of word 0 at the pins
function automatic longint episode_frame_start(int lane, longint crossing);
  return episode_cycle(crossing) +
      ((crossing < episode_first) ? episode_skew_old[lane] : episode_skew_new[lane]);
endfunction

function automatic string episode_kind_name(int kind);
  case (kind)
    FAULT_CRC:    return "CRC errors";
    FAULT_LOSS:   return "lane loss";
    FAULT_MARKER: return "marker errors";
    default:      return "invalid";
  endcase
endfunction

// ----------------------------------------------------------------------------
// Plan drawn from the seed
// ----------------------------------------------------------------------------
function automatic void episode_shuffle(ref int items[$]);
  int other;
  int held;
  for (int i = items.size() - 1; i > 0; i--) begin
    other        = $urandom_range(i, 0);
    held         = items[i];
    items[i]     = items[other];
    items[other] = held;
  end
endfunction

function automatic bit episode_full_lane(int lane);
  return TOWERS_PER_LANE * (lane + 1) <= NUM_TOWERS;
endfunction

// First word taken in HUNT after a loss of at least BCN_ERR_LIMIT frames
function automatic longint episode_hunt_start();
  return episode_cycle(episode_first + episode_limit - 1) + episode_align - 2;
endfunction

// Word of a returning frame at which HUNT starts after a loss
function automatic int episode_skew_word(int skew);
  return (episode_align - 2 - skew) % CROSSING_CYCLES;
endfunction

// Next skew of the latency's own sequence, which runs through 0 to 16 in a new
// order on every pass. A lane that must skip a frame takes the first skew
// whose HUNT starts after word 2, from the next pass if none is left.
function automatic int episode_draw_skew(int align_index, bit skip);
  int skews[$];
  int skew;
  for (int pass = 0; pass < 2; pass++) begin
    if (pass > 0 || episode_skew_pool[align_index].size() == 0) begin
      skews.delete();
      for (int value = 0; value < EPISODE_NUM_SKEWS; value++) skews.push_back(value);
      episode_shuffle(skews);
      foreach (skews[i]) episode_skew_pool[align_index].push_back(skews[i]);
    end
    foreach (episode_skew_pool[align_index][i]) begin
      skew = episode_skew_pool[align_index][i];
      if (!skip || episode_skew_word(skew) >= EPISODE_SKIP_WORD) begin
        episode_skew_pool[align_index].delete(i);
        return skew;
      end
    end
  end
  fail("no skew left to draw");
  return 0;
endfunction

// A lost lane must come back after its last old frame has ended
function automatic int episode_min_loss(int lane);
  int length;
  length = (episode_skew_old[lane] - episode_skew_new[lane] + CROSSING_CYCLES - 1) /
      CROSSING_CYCLES;
  return (length > episode_limit) ? length : episode_limit;
endfunction

// Shortest loss whose drop falls in the gap
function automatic int episode_gap_loss(int lane);
  return (episode_align - 2 - episode_skew_new[lane]) / CROSSING_CYCLES + episode_limit;
endfunction

// Word of the first frames back at which HUNT starts, or -1 when it starts
// before the first of them
function automatic int episode_plan_drop_word(int lane);
  longint offset;
  offset = episode_hunt_start() - episode_frame_start(lane, episode_first + episode_length[lane]);
  return (offset > 0) ? int'(offset % CROSSING_CYCLES) : -1;
endfunction

function automatic longint episode_plan_candidate(int lane);
  longint crossing;
  crossing = episode_first + episode_length[lane];
  if (episode_kind[lane] != FAULT_LOSS) return crossing;
  while (episode_frame_start(lane, crossing) + 2 < episode_hunt_start()) crossing++;
  return crossing;
endfunction

function automatic string episode_plan_note(int lane);
  string text;
  text = "";
  if (lane == episode_watch) text = ", watched";
  if (episode_drop_word[lane] > 0)
    text = {text, $sformatf(", HUNT from word %0d", episode_drop_word[lane])};
  if (episode_gap_length[lane] > 0)
    text = {text, $sformatf(", %0d frames lost in VERIFY", episode_gap_length[lane])};
  return text;
endfunction

// ----------------------------------------------------------------------------
// Receiver of the specification at frame level
// ----------------------------------------------------------------------------
// Each lane is LOCKED on clean frames before the fault. A lane whose HUNT
// starts after word 2 of a frame sends that frame with a marker-safe CRC, so
// no false marker can match in the rest of it. A bad frame outside LOCKED
// counts as a plan fault.
function automatic void episode_predict(int lane);
  tb_lane_receiver rx;
  frame_outcome_t  outcome;
  longint          low;
  longint          high;
  longint          start;
  int              delivered;

  rx               = new();
  episode_rx[lane] = rx;
  low              = episode_first - EPISODE_BEFORE;
  high             = episode_last;
  for (longint at = episode_cycle(low); at <= episode_cycle(high) + episode_align; at++) begin

    // Frame ends, seen by a read in the same cycle
    for (longint n = low; n <= high + 2; n++) begin
      start = episode_frame_start(lane, n);
      if (start + WORDS_PER_FRAME - 1 != at || episode_lost(lane, n)) continue;
      outcome = rx.frame(n, start, at, episode_bad(lane, n), episode_lock_good, episode_lock_bad);
      if (outcome inside {OUTCOME_REJECTED, OUTCOME_FELL}) episode_plan_faults++;
    end

    // Alignment read of the crossing whose horizon this is
    for (longint n = low + EPISODE_WARMUP; n <= high; n++) begin
      if (episode_cycle(n) + episode_align - 4 != at) continue;
      delivered = STATUS_GOOD;
      if (episode_bad(lane, n))
        delivered = (episode_kind[lane] == FAULT_MARKER) ? STATUS_MARKER : STATUS_CRC;
      episode_status[episode_key(n, lane)] = rx.read(
          n, episode_frame_start(lane, n), at, episode_lost(lane, n), delivered, episode_limit);
    end

    rx.check_drop(at);
  end
endfunction

// Every lane must drop once, relock on the LOCK_GOOD-th frame from its planned
// candidate and be good in every crossing from that frame on
function automatic void episode_check_plan();
  if (episode_plan_faults != 0)
    fail($sformatf("%0d frames of the plan are bad outside LOCKED", episode_plan_faults));
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (episode_rx[lane].drops != 1 || episode_rx[lane].locks != 1 ||
        episode_rx[lane].state != LANE_LOCKED)
      fail($sformatf(
           "lane %0d: plan gives %0d drops and %0d locks, ending in %s",
           lane,
           episode_rx[lane].drops,
           episode_rx[lane].locks,
           relock_state_name(
               episode_rx[lane].state
           )
           ));
    if (episode_rx[lane].lock_frame != episode_lock_plan[lane])
      fail($sformatf(
           "lane %0d: prediction locks on crossing %0d, plan on %0d",
           lane,
           episode_rx[lane].lock_frame,
           episode_lock_plan[lane]
           ));
    for (longint n = episode_rx[lane].lock_frame; n <= episode_last; n++) begin
      if (episode_status[episode_key(n, lane)] != STATUS_GOOD)
        fail($sformatf(
             "lane %0d: plan has status %0d in crossing %0d after its lock frame",
             lane,
             episode_status[episode_key(
                 n, lane
             )],
             n
             ));
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Episode threads
// ----------------------------------------------------------------------------
task automatic episode_wait_end();
  while (cycle <= episode_cycle(
      episode_last
  ) + episode_align + WORDS_PER_FRAME + LATENCY_LIMIT + CROSSING_CYCLES)
    @(negedge clk_i);
  episode_done = 1;
endtask

task automatic episode_poll();
  relock_read_t read;
  episode_reads.delete();
  while (!episode_done) begin
    read.offset = LANE_STATUS_OFS;
    read.setup  = cycle_at($time);
    reg_read(lane_reg(episode_watch, read.offset), read.value);
    read.ready = cycle_at($time);
    episode_reads.push_back(read);
  end
endtask

// Second loss of the watched lane, from the frame after its candidate
task automatic episode_verify_gap();
  int lane;
  lane = episode_watch;
  if (episode_gap_length[lane] == 0) return;
  relock_wait_start(episode_gap_first[lane]);
  if (phy.loss_frames[lane] != 0)
    fail($sformatf(
         "lane %0d: first loss not over before crossing %0d", lane, episode_gap_first[lane]));
  phy.loss_frames[lane] = episode_gap_length[lane];
endtask

// ----------------------------------------------------------------------------
// Checks of one episode
// ----------------------------------------------------------------------------
// A LANE_STATUS read may show the state after any word from EPISODE_SLACK + 1
// cycles before its setup phase to its PREADY cycle, and one read must fall
// wholly inside the HUNT span of the watched lane
function automatic void episode_check_reads();
  tb_lane_receiver rx;
  longint          earliest;
  int              hunt_reads;
  longint          hunt_start;
  longint          hunt_end;
  if (episode_watch < 0) return;
  rx = episode_rx[episode_watch];
  foreach (episode_reads[i]) begin
    earliest = episode_reads[i].setup - 1 - EPISODE_SLACK;
    if (!rx.held(earliest, episode_reads[i].ready, int'(episode_reads[i].value)))
      fail($sformatf(
           "lane %0d LANE_STATUS read in cycles %0d to %0d is %0d, expected %s to %s",
           episode_watch,
           episode_reads[i].setup,
           episode_reads[i].ready,
           episode_reads[i].value,
           relock_state_name(
               rx.state_at(earliest)
           ),
           relock_state_name(
               rx.state_at(episode_reads[i].ready)
           )
           ));
  end

  hunt_start = rx.drop_cycle;
  hunt_end   = rx.hunt_end;
  hunt_reads = 0;
  foreach (episode_reads[i]) begin
    if (episode_reads[i].setup - 1 - EPISODE_SLACK >= hunt_start && episode_reads[i].ready < hunt_end)
      hunt_reads++;
  end
  note($sformatf(
       "lane %0d: HUNT from cycle %0d to %0d, %0d of %0d LANE_STATUS reads inside it",
       episode_watch,
       hunt_start,
       hunt_end,
       hunt_reads,
       episode_reads.size()
       ));
  if (hunt_end - hunt_start < EPISODE_SPAN_MIN)
    fail($sformatf(
         "lane %0d: HUNT span of %0d cycles is too short to read",
         episode_watch,
         hunt_end - hunt_start
         ));
  else if (hunt_reads == 0)
    fail($sformatf("lane %0d: no LANE_STATUS read inside its HUNT span", episode_watch));
endfunction

// With a VERIFY gap, one read must also fall wholly inside the VERIFY span
function automatic void episode_check_verify_reads();
  tb_lane_receiver rx;
  int              verify_reads;
  longint          verify_start;
  longint          verify_end;
  if (episode_gap_length[episode_watch] == 0) return;
  rx           = episode_rx[episode_watch];
  verify_start = -1;
  verify_end   = -1;
  foreach (rx.change_cycle[i]) begin
    if (rx.change_state[i] == LANE_VERIFY) verify_start = rx.change_cycle[i];
    else if (rx.change_state[i] == LANE_LOCKED && verify_start >= 0)
      verify_end = rx.change_cycle[i];
  end
  verify_reads = 0;
  foreach (episode_reads[i]) begin
    if (episode_reads[i].setup - 1 - EPISODE_SLACK >= verify_start &&
        episode_reads[i].ready < verify_end)
      verify_reads++;
  end
  episode_verify_reads += verify_reads;
  note($sformatf(
       "lane %0d: VERIFY from cycle %0d to %0d, %0d of %0d LANE_STATUS reads inside it",
       episode_watch,
       verify_start,
       verify_end,
       verify_reads,
       episode_reads.size()
       ));
  if (verify_start < 0 || verify_end - verify_start < EPISODE_SPAN_MIN)
    fail($sformatf(
         "lane %0d: VERIFY span from cycle %0d to %0d is too short to read",
         episode_watch,
         verify_start,
         verify_end
         ));
  else if (verify_reads == 0)
    fail($sformatf("lane %0d: no LANE_STATUS read inside its VERIFY span", episode_watch));
endfunction

// Failed-lane bit of every lane in every output frame of the episode
function automatic void episode_check_frames();
  int         index;
  int         found;
  out_frame_t frame;
  lane_mask_t mask;
  for (longint n = episode_first - 2; n <= episode_last; n++) begin
    index = int'(n % SEQ_COUNT);
    if (timing.hist_crossing[index] != n) begin
      fail($sformatf("no label for crossing %0d", n));
      continue;
    end
    found = gt.find_recent(timing.hist_bcn[index], timing.hist_orbit[index], frame);
    if (found != 1) begin
      fail($sformatf("%0d output frames for crossing %0d", found, n));
      continue;
    end
    mask = gt.failed_lanes(frame);
    episode_frames_checked++;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mask[lane] != (episode_status[episode_key(n, lane)] != STATUS_GOOD))
        fail($sformatf(
             "crossing %0d (data BCN %0d): lane %0d %s, status %0d expected",
             n,
             timing.hist_bcn[index],
             lane,
             mask[lane] ? "failed" : "good",
             episode_status[episode_key(
                 n, lane
             )]
             ));
    end
  end
endfunction

// Statuses of the episode added to the counts since the last clear
function automatic void episode_count();
  int status;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    for (longint n = episode_first - EPISODE_BEFORE + EPISODE_WARMUP; n <= episode_last; n++) begin
      status = episode_status[episode_key(n, lane)];
      case (status)
        STATUS_CRC:      episode_expected[lane][COUNTER_CRC]++;
        STATUS_MARKER:   episode_expected[lane][COUNTER_MARKER]++;
        STATUS_BCN:      episode_expected[lane][COUNTER_BCN]++;
        STATUS_ALIGN:    episode_expected[lane][COUNTER_ALIGN]++;
        STATUS_UNLOCKED: episode_expected[lane][COUNTER_UNLOCKED]++;
        default:         ;
      endcase
    end
  end
endfunction

task automatic episode_check_counters();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    reg_expect(lane_reg(lane, LANE_STATUS_OFS), 32'(LANE_LOCKED));
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      reg_expect(lane_reg(lane, LANE_CRC_OFS + REG_ADDR_W'(4 * counter)),
                 32'(episode_expected[lane][counter]));
    end
  end
endtask

// ----------------------------------------------------------------------------
// One episode
// ----------------------------------------------------------------------------
// Every lane faults in the same crossing. The lanes of one half of the
// setting's order lose frames and come back at a new skew, and the others take
// LOCK_BAD CRC or marker errors, the two by turns on each lane. The first lost
// lane is watched, and its loss is long enough for a LANE_STATUS read in HUNT.
// At a LOCK_GOOD above 1 it also loses the frames after its candidate, so that
// a read falls in VERIFY.
task automatic episode_run(int number, int align_index, int order[$]);
  int     lost;
  int     prelock_lane;
  int     skip_lane;
  int     word;
  longint latest;

  relock_wait_start(timing.crossings + 3);
  episode_first       = timing.crossings;
  episode_first_cycle = cycle + 1;

  // Lost lanes with a role
  episode_watch       = order[EPISODE_LOSSES*number];
  prelock_lane        = -1;
  skip_lane           = -1;
  if (number == 0 && episode_align >= EPISODE_PRELOCK_MIN)
    prelock_lane = order[EPISODE_LOSSES*number+1];
  for (int k = 1; k < EPISODE_LOSSES && number > 0; k++) begin
    lost = order[EPISODE_LOSSES*number+k];
    if (skip_lane < 0 && episode_full_lane(lost)) skip_lane = lost;
  end

  // Kinds, skews and lengths
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    episode_kind[lane]       = episode_bad_kind[lane];
    episode_skew_old[lane]   = phy.skew[lane];
    episode_skew_new[lane]   = phy.skew[lane];
    episode_length[lane]     = episode_lock_bad;
    episode_gap_first[lane]  = -1;
    episode_gap_length[lane] = 0;
  end
  for (int k = 0; k < EPISODE_LOSSES; k++) begin
    lost               = order[EPISODE_LOSSES*number+k];
    episode_kind[lost] = FAULT_LOSS;
    if (lost == episode_watch) begin
      episode_skew_new[lost] = episode_draw_skew(align_index, 0);
      episode_length[lost]   = EPISODE_WATCH_LOSS;
    end else if (lost == prelock_lane) begin
      // A skew of ALIGN_LATENCY - 30 or less gives two pre-lock reads, and at
      // that skew or one below it, HUNT starts at word 1 or 2 of a frame
      episode_skew_new[lost] = episode_align - EPISODE_PRELOCK_MIN -
          $urandom_range(episode_align > EPISODE_PRELOCK_MIN, 0);
      episode_length[lost] = $urandom_range(episode_limit + 2, episode_min_loss(lost));
    end else if (lost == skip_lane) begin
      episode_skew_new[lost] = episode_draw_skew(align_index, 1);
      episode_length[lost]   = $urandom_range(episode_gap_loss(lost) - 1, episode_min_loss(lost));
    end else begin
      episode_skew_new[lost] = episode_draw_skew(align_index, 0);
      episode_length[lost]   = $urandom_range(episode_gap_loss(lost) + 2, episode_min_loss(lost));

      // The short lane cannot be made marker-safe, so it skips no frame
      if (!episode_full_lane(lost) && episode_plan_drop_word(lost) >= EPISODE_SKIP_WORD)
        episode_length[lost] = episode_gap_loss(lost);
    end
  end

  // Requests to the link model
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    case (episode_kind[lane])
      FAULT_LOSS: begin
        phy.loss_frames[lane] = episode_length[lane];
        phy.skew[lane]        = episode_skew_new[lane];
        if (episode_plan_drop_word(lane) >= EPISODE_SKIP_WORD)
          phy.marker_safe[lane] = int'(episode_plan_candidate(lane) - episode_first);
      end
      FAULT_CRC: begin
        phy.crc_faults[lane]   = episode_lock_bad;
        episode_bad_kind[lane] = FAULT_MARKER;
      end
      default: begin
        phy.marker_faults[lane] = episode_lock_bad;
        episode_bad_kind[lane]  = FAULT_CRC;
      end
    endcase
  end

  // Lock frames of the plan
  latest = episode_first;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    episode_lock_plan[lane] = episode_plan_candidate(lane) + episode_lock_good - 1;
    if (lane == episode_watch && episode_lock_good > 1) begin
      episode_gap_first[lane]  = episode_plan_candidate(lane) + 1;
      episode_gap_length[lane] = EPISODE_VERIFY_GAP + $urandom_range(2, 0);
      episode_lock_plan[lane] += episode_gap_length[lane];
    end
    if (episode_lock_plan[lane] > latest) latest = episode_lock_plan[lane];
    episode_skew_seen[align_index][episode_skew_new[lane]] = 1;
    episode_drop_word[lane] = -1;
    if (episode_kind[lane] == FAULT_LOSS) begin
      word                    = episode_plan_drop_word(lane);
      episode_drop_word[lane] = word;
      if (word <= 0) episode_drop_seen[DROP_BETWEEN]++;
      else if (word < EPISODE_SKIP_WORD) episode_drop_seen[DROP_CANDIDATE]++;
      else episode_drop_seen[DROP_SKIP]++;
    end
  end
  episode_last = latest + 1 + EPISODE_AFTER;

  // Prediction and plan
  episode_status.delete();
  episode_plan_faults = 0;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    episode_predict(lane);
    note($sformatf(
         "lane %0d: %s of %0d frames from crossing %0d, skew %0d to %0d, lock frame %0d, %0d pre-lock reads%s",
         lane,
         episode_kind_name(
             episode_kind[lane]
         ),
         episode_length[lane],
         episode_first,
         episode_skew_old[lane],
         episode_skew_new[lane],
         episode_rx[lane].lock_frame,
         episode_rx[lane].prelock_reads,
         episode_plan_note(
             lane
         )
         ));
    if (episode_rx[lane].prelock_reads <= PRELOCK_READS)
      episode_prelock_seen[episode_limit-1][episode_rx[lane].prelock_reads]++;
  end
  episode_check_plan();

  episode_done = 0;
  fork
    episode_wait_end();
    episode_poll();
    episode_verify_gap();
  join

  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (phy.crc_faults[lane] != 0 || phy.marker_faults[lane] != 0 || phy.loss_frames[lane] != 0)
      fail($sformatf("lane %0d: faults of the plan not all sent", lane));
  end
  episode_check_reads();
  episode_check_verify_reads();
  episode_check_frames();
  episode_count();
  episode_check_counters();
  episode_relocks += NUM_LANES;
endtask

// ----------------------------------------------------------------------------
// One setting
// ----------------------------------------------------------------------------
task automatic episode_setting(int step, int align_index, int limit, int lock_good);
  int order[$];
  episode_align     = episode_latencies[align_index];
  episode_lock_good = lock_good;
  episode_lock_bad  = 2 + step % 2;
  episode_limit     = limit;
  gt.disarm();
  reg_write(ALIGN_LATENCY_ADDR, 32'(episode_align));
  reg_write(LOCK_GOOD_ADDR, 32'(episode_lock_good));
  reg_write(LOCK_BAD_ADDR, 32'(episode_lock_bad));
  reg_write(BCN_ERR_LIMIT_ADDR, 32'(episode_limit));
  wait_boundary();
  start_run();
  if (int'(timing.active.align_latency) != episode_align)
    fail("testbench did not copy ALIGN_LATENCY before the run");
  note($sformatf(
       "setting %0d: ALIGN_LATENCY %0d, BCN_ERR_LIMIT %0d, LOCK_GOOD %0d, LOCK_BAD %0d",
       step,
       episode_align,
       episode_limit,
       episode_lock_good,
       episode_lock_bad
       ));

  // Counters from the clear of start_run
  check_lanes_locked();
  check_lane_counters_zero();
  foreach (episode_expected[lane, counter]) episode_expected[lane][counter] = 0;
  ro.ready_percent          = 100;
  timing.accept_denominator = 4;
  timing.accepts_on         = 1;

  for (int lane = 0; lane < NUM_LANES; lane++) order.push_back(lane);
  episode_shuffle(order);
  for (int number = 0; number < EPISODE_COUNT; number++) episode_run(number, align_index, order);

  // Queue empty before the STOP, so that no accept meets it
  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);
  wait_crossings(4);
  stop_run();
endtask

task automatic test_relock_limit();
  int settings[$];
  int align_index;
  int bcn_limit;
  int good;

  // Skews, bad-frame kinds and ALIGN_LATENCY pair, one of them high enough for
  // two pre-lock reads
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    phy.skew[lane]         = $urandom_range(EPISODE_NUM_SKEWS - 1, 0);
    episode_bad_kind[lane] = $urandom_range(1, 0) ? FAULT_CRC : FAULT_MARKER;
  end
  episode_latencies[0] = $urandom_range(ALIGN_LATENCY_MAX, EPISODE_PRELOCK_MIN);
  episode_latencies[1] = $urandom_range(episode_latencies[0] - 1, ALIGN_LATENCY_MIN);
  foreach (episode_skew_pool[a]) episode_skew_pool[a].delete();
  foreach (episode_skew_seen[a, skew]) episode_skew_seen[a][skew] = 0;
  foreach (episode_prelock_seen[limit, count]) episode_prelock_seen[limit][count] = 0;
  foreach (episode_drop_seen[kind]) episode_drop_seen[kind] = 0;
  episode_verify_reads   = 0;
  episode_relocks        = 0;
  episode_frames_checked = 0;

  // Settings in a random order
  for (int code = 0; code < EPISODE_SETTINGS; code++) settings.push_back(code);
  episode_shuffle(settings);

  apb.log_setup = 1;
  write_thresholds();
  write_trig(0);
  reg_write(L1_LATENCY_ADDR, 32'd40);
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  start_crossings(EPISODE_ORBIT);

  note($sformatf("ALIGN_LATENCY %0d and %0d", episode_latencies[0], episode_latencies[1]));
  foreach (settings[step]) begin
    align_index = settings[step] / 4;
    bcn_limit   = settings[step] / 2 % 2 + 1;
    good        = episode_lock_goods[settings[step]%2];
    episode_setting(step, align_index, bcn_limit, good);
  end

  // Coverage of skews and pre-lock reads
  foreach (episode_skew_seen[a, skew]) begin
    if (!episode_skew_seen[a][skew])
      fail($sformatf(
           "no lane relocked at skew %0d with ALIGN_LATENCY %0d", skew, episode_latencies[a]));
  end
  for (int limit = 0; limit < EPISODE_MAX_LIMIT; limit++) begin
    note($sformatf(
         "BCN_ERR_LIMIT %0d: relocks with 0, 1 and 2 pre-lock reads %0d, %0d, %0d",
         limit + 1,
         episode_prelock_seen[limit][0],
         episode_prelock_seen[limit][1],
         episode_prelock_seen[limit][2]
         ));
    if (episode_prelock_seen[limit][PRELOCK_READS] == 0)
      fail($sformatf(
           "no relock with %0d pre-lock reads at BCN_ERR_LIMIT %0d", PRELOCK_READS, limit + 1));
  end

  // Coverage of HUNT starts after a loss
  note($sformatf(
       "HUNT after a loss between frames %0d, at word 1 or 2 %0d, after word 2 %0d, %0d reads in VERIFY",
       episode_drop_seen[DROP_BETWEEN],
       episode_drop_seen[DROP_CANDIDATE],
       episode_drop_seen[DROP_SKIP],
       episode_verify_reads
       ));
  foreach (episode_drop_seen[kind]) begin
    if (episode_drop_seen[kind] == 0)
      fail($sformatf("no HUNT start of class %0d after a loss", kind));
  end
  note(
      $sformatf(
      "%0d relocks, %0d output frames checked lane by lane", episode_relocks, episode_frames_checked
      ));
endtask

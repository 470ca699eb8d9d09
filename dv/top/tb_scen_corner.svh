// ============================================================================
// tb_scen_corner.svh : data-path corner scenario
// ============================================================================

// ----------------------------------------------------------------------------
// Tower patterns held by the PHY model
// ----------------------------------------------------------------------------
function automatic void corner_clear();
  for (int eta = 0; eta < ETA; eta++) begin
    for (int phi = 0; phi < PHI; phi++) begin
      phy.em[eta][phi]  = '0;
      phy.had[eta][phi] = '0;
    end
  end
endfunction

function automatic void corner_block(int eta0, int phi0, int rows, int columns,
                                     logic [RAW_W-1:0] em, logic [RAW_W-1:0] had);
  for (int eta = eta0; eta < eta0 + rows; eta++) begin
    for (int phi = phi0; phi < phi0 + columns; phi++) begin
      phy.em[eta][phi]  = em;
      phy.had[eta][phi] = had;
    end
  end
endfunction

// Array row and column of a core position given in sixteenths of the core
// height and thirty-seconds of its width, so that the default build takes the
// position as written and a smaller core keeps the same layout
function automatic int corner_row(int row);
  return HALO + row * CORE_ETA / 16;
endfunction

function automatic int corner_column(int column);
  return HALO + column * CORE_PHI / 32;
endfunction

// 3x3 sums of a 3x3 block peaking at its centre
function automatic void corner_jet_peak(int eta, int phi);
  corner_block(eta - 1, phi - 1, 3, 3, 10'd40, 10'd20);
  phy.em[eta][phi]  = 10'd200;
  phy.had[eta][phi] = 10'd100;
endfunction

// One tower pattern per step, each held alone, so that no pattern reaches
// into the windows of another on a small core
localparam int CORNER_STEPS = 15;
localparam int CORNER_HOLD = 4;
localparam int CORNER_ALL_STEP = CORNER_STEPS - 1;

function automatic void corner_pattern(int step);
  corner_clear();
  case (step)
    // Equal EM towers for the electron/photon finder and equal 3x3 sums for
    // the jet finder, each of which must give exactly one object
    0: corner_block(corner_row(4), corner_column(6), 5, 5, 10'd40, 10'd0);
    1: corner_block(corner_row(1), corner_column(20), 2, 2, 10'd300, 10'd0);
    2: corner_block(corner_row(10), corner_column(22), 3, 3, 10'd120, 10'd20);

    // EM maxima in the halo next to a smaller core tower, one side at a time
    3: begin
      phy.em[HALO-1][corner_column(12)] = 10'd900;
      phy.em[HALO][corner_column(12)]   = 10'd899;
    end
    4: begin
      phy.em[ETA-HALO][corner_column(20)]   = 10'd900;
      phy.em[ETA-HALO-1][corner_column(20)] = 10'd899;
    end
    5: begin
      phy.em[corner_row(6)][HALO-1] = 10'd900;
      phy.em[corner_row(6)][HALO]   = 10'd899;
    end
    6: begin
      phy.em[corner_row(9)][PHI-HALO]   = 10'd900;
      phy.em[corner_row(9)][PHI-HALO-1] = 10'd899;
    end
    7: begin
      corner_block(HALO - 2, corner_column(26), 3, 3, 10'd0, 10'd400);
      phy.had[HALO][corner_column(26)+1] = 10'd300;
    end

    // 3x3 sums peaking in the halo row or column next to the core
    8:  corner_jet_peak(HALO - 1, corner_column(6));
    9:  corner_jet_peak(ETA - HALO, corner_column(24));
    10: corner_jet_peak(corner_row(5), HALO - 1);
    11: corner_jet_peak(corner_row(10), PHI - HALO);

    // Saturated front ends in single towers, then in every tower
    12: begin
      phy.em[corner_row(5)][corner_column(16)]   = '1;
      phy.had[corner_row(11)][corner_column(25)] = '1;
      phy.em[corner_row(11)][corner_column(25)]  = 10'd200;
    end
    13: begin
      corner_block(corner_row(13), corner_column(4), 2, 2, 10'd100, 10'd50);
      phy.em[corner_row(13)+1][corner_column(4)+1] = '1;
    end
    default: corner_block(0, 0, ETA, PHI, '1, '1);
  endcase
endfunction

// Case name and the rule that the reference model applies to its own objects
function automatic string corner_case_name(int step);
  case (step)
    0:       return "plateau_em_5x5 one_each";
    1:       return "plateau_em_2x2 one_each";
    2:       return "plateau_3x3 one_each";
    3:       return "eg_halo_above no_cluster";
    4:       return "eg_halo_below no_cluster";
    5:       return "eg_halo_left no_cluster";
    6:       return "eg_halo_right no_cluster";
    7:       return "had_halo_above no_object";
    8:       return "jet_halo_above no_object";
    9:       return "jet_halo_below no_object";
    10:      return "jet_halo_left no_object";
    11:      return "jet_halo_right no_object";
    12:      return "sat_single sat_object";
    13:      return "sat_cluster sat_object";
    default: return "sat_all sat_sums";
  endcase
endfunction

function automatic int corner_tower_lane(int eta, int phi);
  return (phi * ETA + eta) / TOWERS_PER_LANE;
endfunction

// Disabled lane, chosen from the tower map so that it carries no tower of the
// directed patterns. The last pattern saturates every tower and is left out.
// Full lanes with core towers are preferred, then other full lanes.
function automatic int corner_free_lane();
  bit used[NUM_LANES];
  int rank;
  int best;
  int choice;
  for (int lane = 0; lane < NUM_LANES; lane++) used[lane] = 0;
  for (int step = 0; step < CORNER_ALL_STEP; step++) begin
    corner_pattern(step);
    for (int eta = 0; eta < ETA; eta++) begin
      for (int phi = 0; phi < PHI; phi++) begin
        if (phy.em[eta][phi] != 0 || phy.had[eta][phi] != 0) used[corner_tower_lane(eta, phi)] = 1;
      end
    end
  end
  corner_clear();

  best   = -1;
  choice = -1;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (used[lane]) continue;
    rank = 0;
    if (TOWERS_PER_LANE * (lane + 1) <= NUM_TOWERS) rank = lane_core_towers(lane) > 0 ? 2 : 1;
    if (rank > best) begin
      best   = rank;
      choice = lane;
    end
  end
  if (choice < 0) fail("every lane carries a tower of a directed pattern");
  return choice;
endfunction

// One line of cases.log: the phase-0 cycles of the crossings that surely carry
// the pattern, its name and rule, then every directed tower as eta:phi:em:had.
// The towers of the disabled lane are left out of the last pattern.
int corner_case_fd;
int corner_cases;

function automatic void corner_log_case(int step, longint from, longint to, int disabled_lane);
  $fwrite(corner_case_fd, "%0d %0d %s", from, to, corner_case_name(step));
  for (int eta = 0; eta < ETA; eta++) begin
    for (int phi = 0; phi < PHI; phi++) begin
      if (phy.em[eta][phi] == 0 && phy.had[eta][phi] == 0) continue;
      if (step == CORNER_ALL_STEP && corner_tower_lane(eta, phi) == disabled_lane) continue;
      $fwrite(corner_case_fd, " %0d:%0d:%0d:%0d", eta, phi, phy.em[eta][phi], phy.had[eta][phi]);
    end
  end
  $fwrite(corner_case_fd, "\n");
  corner_cases++;
endfunction

// Accept whose readout window crosses the 512-row wrap of the latency buffer
task automatic corner_wrap_accept(int first_row);
  int target;
  int waited;
  target = (first_row + int'(timing.active.l1_latency) + int'(timing.active.pre)) % SEQ_COUNT;
  waited = 0;
  while (timing.seq != (target + SEQ_COUNT - 1) % SEQ_COUNT) begin
    @(posedge clk_i);
    waited++;
    if (waited > (SEQ_COUNT + 2) * CROSSING_CYCLES) begin
      fail("sequence number for the wrap accept never reached");
      return;
    end
  end
  timing.accept_request = 1;
  note($sformatf("accept at sequence %0d for a window from row %0d", target, first_row));
  wait_crossings(2);
endtask

// ----------------------------------------------------------------------------
// Lane counters
// ----------------------------------------------------------------------------
localparam int CORNER_ORBIT = 64;
localparam int CORNER_LATE_RUN = 24;
localparam int CORNER_LATE_LOSS = 6;
localparam int CORNER_BCN_BIT = 7;

// Link words of one lane at the pins
bit corner_pin_valid[longint];
lane_word_t corner_pin_word[longint];
longint corner_pin_from;

// Alignment reads of the crossings from the one whose phase-0 cycle is base,
// in the cycles from `from` up to but excluding `to`
function automatic int corner_reads_between(longint base, longint from, longint to,
                                            int align_latency);
  int count;
  count = 0;
  for (longint read = base + align_latency - 4; read < to; read += CROSSING_CYCLES) begin
    if (read >= from) count++;
  end
  return count;
endfunction

// Cycle of the word that relocks a lane whose lock dropped with the word of
// drop_cycle. HUNT finds the marker of the first frame whose word 0 follows the
// drop, and that frame with LOCK_GOOD - 1 more frames locks the lane.
function automatic int corner_lock_cycle(int drop_cycle, int skew);
  int frame;
  frame = 0;
  while (CROSSING_CYCLES * frame + skew <= drop_cycle) frame++;
  return CROSSING_CYCLES * (frame + LOCK_GOOD_RESET - 1) + skew + WORDS_PER_FRAME - 1;
endfunction

// Reads of a locked lane that see word 4 but not word 8 of the frame with the
// expected tag, so every crossing reads as an alignment error
function automatic bit corner_reads_mid_frame(int skew, int align_latency);
  return skew + 4 <= align_latency - 4 && align_latency - 4 < skew + WORDS_PER_FRAME - 1;
endfunction

task automatic corner_record(int lane, int cycles);
  corner_pin_valid.delete();
  corner_pin_word.delete();
  corner_pin_from = -1;
  repeat (cycles) begin
    @(negedge clk_i);
    if (corner_pin_from < 0) corner_pin_from = cycle;
    if (link_valid_i[lane]) begin
      corner_pin_valid[cycle] = 1;
      corner_pin_word[cycle]  = link_data_i[lane];
    end
  end
endtask

// Nine words at the pins from the first valid one at or after `from`, and the
// cycle of the last (-1 when the record ends first)
function automatic longint corner_pin_frame(longint from, longint record_end, output frame_t frame);
  int word;
  frame = '0;
  word  = 0;
  for (longint at = from; at <= record_end; at++) begin
    if (!corner_pin_valid.exists(at)) continue;
    frame[word] = corner_pin_word[at];
    word++;
    if (word == WORDS_PER_FRAME) return at;
  end
  return -1;
endfunction

function automatic logic [11:0] corner_frame_marker(frame_t frame);
  return {frame[0][63:60], frame[1][63:60], frame[2][63:60]};
endfunction

function automatic bit corner_frame_good(frame_t frame);
  logic [15:0] crc;
  crc = {frame[5][63:60], frame[6][63:60], frame[7][63:60], frame[8][63:60]};
  return corner_frame_marker(frame) == LINK_MARKER && crc == link_crc(frame);
endfunction

// First word after `after` that completes three overhead nibbles equal to the
// marker, with the history taken from the words before it whatever the state
function automatic longint corner_hunt(longint after, longint record_end);
  logic [11:0] history;
  history = '0;
  for (longint at = corner_pin_from; at <= record_end; at++) begin
    if (!corner_pin_valid.exists(at)) continue;
    history = {history[7:0], corner_pin_word[at][63:60]};
    if (at > after && history == LINK_MARKER) return at;
  end
  return -1;
endfunction

// The candidate at word2 and the LOCK_GOOD - 1 frames after it must be good.
// Returns the cycle of the word that locks the lane.
function automatic longint corner_relock(int lane, longint word2, longint record_end);
  frame_t frame;
  longint at;
  at = word2 - 2;
  for (int count = 0; count < LOCK_GOOD_RESET; count++) begin
    at = corner_pin_frame(at, record_end, frame);
    if (at < 0 || !corner_frame_good(frame)) begin
      fail($sformatf(
           "lane %0d: frame %0d of the relock after cycle %0d is not good", lane, count, word2));
      return -1;
    end
    at++;
  end
  return at - 1;
endfunction

task automatic corner_expect_lane(int lane, int crc, int marker, int bcn, int align, int unlocked);
  int          expected[5];
  logic [31:0] data;
  expected = '{crc, marker, bcn, align, unlocked};
  for (int index = 0; index < 5; index++) begin
    reg_read(lane_reg(lane, LANE_CRC_OFS + REG_ADDR_W'(4 * index)), data);
    if (data != 32'(expected[index])) begin
      fail($sformatf(
           "lane %0d counter %02x is %0d, expected %0d",
           lane,
           LANE_CRC_OFS + 4 * index,
           data,
           expected[index]
           ));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
task automatic test_corners();
  int     lanes           [$];
  int     late_lane;
  int     relock_lane;
  int     disabled_lane;
  int     marker_lane;
  int     bcn_lane;
  int     crc_lane;
  int     align_latency;
  int     relock_skew;
  int     relock_drop;
  int     relock_lock;
  int     relock_crc;
  int     relock_unlocked;
  int     late_slip;
  int     late_skew;
  int     late_bcn;
  int     late_align;
  int     late_unlocked;
  int     prelock;
  longint late_base;
  longint late_drop;
  longint late_word2;
  longint late_lock;
  longint loss_base;
  longint loss_last;
  longint loss_read;
  longint loss_drop;
  longint loss_resume;
  longint loss_lock;
  longint at;
  longint record_end;
  longint pattern_cycle;
  frame_t frame;

  disabled_lane = corner_free_lane();
  if (disabled_lane < 0) return;
  pick_fault_lanes(6, lanes);
  if (lanes.size() < 6) return;
  for (int k = 0; k < lanes.size(); k++) begin
    if (lanes[k] == disabled_lane) begin
      lanes.delete(k);
      break;
    end
  end
  if (lanes.size() == 6) lanes.delete(2);
  late_lane   = lanes[0];
  relock_lane = lanes[1];
  marker_lane = lanes[2];
  bcn_lane    = lanes[3];
  crc_lane    = lanes[4];
  late_slip   = 3;
  relock_skew = 16;
  note($sformatf(
       "late lane %0d, relock lane %0d, lane %0d disabled, marker lane %0d, BCN lane %0d, CRC lane %0d",
       late_lane,
       relock_lane,
       disabled_lane,
       marker_lane,
       bcn_lane,
       crc_lane
       ));

  phy.random_skews();
  phy.skew[late_lane]   = 16;
  phy.skew[relock_lane] = relock_skew;
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  disable_one_lane(disabled_lane);
  write_trig(0);
  start_crossings(CORNER_ORBIT);
  start_run();
  check_lanes_locked();
  align_latency             = int'(timing.active.align_latency);
  ro.ready_percent          = 60;
  timing.accept_denominator = 12;
  timing.accepts_on         = 1;

  // Directed tower patterns. A pattern written in cycle x is certain to be in
  // the frames of crossings whose phase-0 cycle is from x + 2 up to the cycle
  // before the next write, because the PHY model may build frames for the
  // next cycle before or after the write in the same clock edge.
  corner_case_fd            = $fopen({out_dir, "/cases.log"}, "w");
  if (corner_case_fd == 0) fail("cannot open cases.log");
  phy.hold_towers = 1;
  for (int step = 0; step < CORNER_STEPS; step++) begin
    corner_pattern(step);
    pattern_cycle = cycle;
    wait_crossings(CORNER_HOLD);
    corner_log_case(step, pattern_cycle + 2, cycle - 1, disabled_lane);
  end
  phy.hold_towers = 0;
  $fclose(corner_case_fd);

  // The misframed tag 0xA5 of the late lane and the tag of the BCN lane with
  // bit 7 flipped must never be an expected crossing number
  if (timing.orbit_length > (1 << CORNER_BCN_BIT)) fail("orbit too long for the corner lanes");

  // Lane errors of every kind, a CRC failure with relock, a lane made late
  phy.crc_faults[relock_lane]    = LOCK_BAD_RESET;
  phy.marker_faults[marker_lane] = 1;
  phy.bcn_fault_bit[bcn_lane]    = CORNER_BCN_BIT;
  phy.bcn_faults[bcn_lane]       = 1;
  phy.crc_faults[crc_lane]       = 1;
  phy.marker_safe[late_lane]     = LOCK_BAD_RESET;
  phy.slip_words[late_lane]      = late_slip;
  while (phy.slip_words[late_lane] != 0) @(posedge clk_i);
  late_skew = phy.skew[late_lane];
  corner_record(late_lane, (LOCK_BAD_RESET + LOCK_GOOD_RESET + 4) * CROSSING_CYCLES + late_skew);
  record_end = cycle;
  late_base = phy.slip_crossing[late_lane];

  // Late lane after the slip. The frame before the inserted words is good, and
  // the LOCKED receiver then frames nine words at a time from the first
  // inserted word. Each of these LOCK_BAD frames must carry a marker error,
  // and lock drops with the last of them.
  at = corner_pin_frame(phy.slip_start[late_lane] - WORDS_PER_FRAME, record_end, frame);
  if (at != phy.slip_start[late_lane] - 1 || !corner_frame_good(frame)) begin
    fail("late lane: no good frame just before the slip");
  end
  at = phy.slip_start[late_lane];
  for (int count = 0; count < LOCK_BAD_RESET; count++) begin
    at = corner_pin_frame(at, record_end, frame);
    if (at < 0) begin
      fail("late lane: record ends inside the misframed frames");
      break;
    end
    if (corner_frame_marker(frame) == LINK_MARKER) begin
      fail($sformatf("late lane: misframed frame %0d carries the marker", count));
    end
    at++;
  end
  late_drop  = at - 1;

  // HUNT must find no marker before word 2 of the first frame that starts
  // after the drop, and that frame and the next LOCK_GOOD - 1 relock the lane
  late_word2 = late_base + late_skew + 2;
  while (late_word2 - 2 <= late_drop) late_word2 += CROSSING_CYCLES;
  at = corner_hunt(late_drop, record_end);
  if (at != late_word2) begin
    fail($sformatf(
         "late lane: first marker after the drop in cycle %0d ends in cycle %0d, not %0d",
         late_drop,
         at,
         late_word2
         ));
  end
  late_lock     = corner_relock(late_lane, late_word2, record_end);
  late_bcn      = corner_reads_between(late_base, late_base, late_drop, align_latency);
  late_unlocked = corner_reads_between(late_base, late_drop, late_lock, align_latency);
  if (late_bcn >= BCN_ERR_LIMIT_RESET) fail("late lane drops on crossing-number errors");
  note($sformatf(
       "late lane: slip at crossing cycle %0d, lock dropped in %0d, relocked in %0d",
       late_base,
       late_drop,
       late_lock
       ));

  // Late lane back on time. Its frames are lost until BCN_ERR_LIMIT
  // crossing-number errors drop lock, and resume at the skew before the slip.
  wait_crossings(CORNER_LATE_RUN);
  phy.skew[late_lane]        = late_skew - late_slip;
  phy.loss_frames[late_lane] = CORNER_LATE_LOSS;
  while (phy.loss_frames[late_lane] == CORNER_LATE_LOSS) @(posedge clk_i);
  corner_record(late_lane, (CORNER_LATE_LOSS + LOCK_GOOD_RESET + 2) * CROSSING_CYCLES + 16);
  record_end  = cycle;
  loss_base   = phy.loss_crossing[late_lane];
  loss_last   = loss_base - CROSSING_CYCLES + late_skew + WORDS_PER_FRAME - 1;
  loss_read   = loss_base + align_latency - 4;
  loss_drop   = loss_base + CROSSING_CYCLES * (BCN_ERR_LIMIT_RESET - 1) + align_latency - 2;
  loss_resume = loss_base + CROSSING_CYCLES * CORNER_LATE_LOSS + late_skew - late_slip;
  for (at = loss_last + 1; at < loss_resume; at++) begin
    if (corner_pin_valid.exists(at)) fail($sformatf("late lane: word in loss cycle %0d", at));
  end
  if (!corner_pin_valid.exists(loss_last) || !corner_pin_valid.exists(loss_resume)) begin
    fail("late lane: loss does not start or end as planned");
  end
  if (loss_last > loss_read || loss_drop >= loss_resume) fail("late lane: loss too short");
  at = corner_hunt(loss_drop, record_end);
  if (at != loss_resume + 2) begin
    fail($sformatf(
         "late lane: first marker after the loss ends in cycle %0d, not %0d", at, loss_resume + 2));
  end
  loss_lock = corner_relock(late_lane, loss_resume + 2, record_end);
  late_bcn += BCN_ERR_LIMIT_RESET;
  late_unlocked += corner_reads_between(late_base, loss_drop, loss_lock, align_latency);
  late_align = 0;
  if (corner_reads_mid_frame(late_skew, align_latency)) begin
    late_align = corner_reads_between(late_base, late_lock, loss_read, align_latency);
  end

  // The first reads after the relock find no slot, so they are unlocked crossings
  prelock = (late_align < PRELOCK_READS) ? late_align : PRELOCK_READS;
  late_align -= prelock;
  late_unlocked += prelock;
  note($sformatf(
       "late lane: frames lost from crossing cycle %0d, relocked in cycle %0d", loss_base, loss_lock
       ));
  wait_crossings(20);
  check_lanes_locked();

  // Readout windows across the latency-buffer wrap
  corner_wrap_accept(SEQ_COUNT - 1);
  corner_wrap_accept(SEQ_COUNT - 2);

  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);

  // Relocking lane, counted from the crossing of its first bad frame. The
  // read of a crossing sees the words up to phase 0 + ALIGN_LATENCY - 4, and
  // the last word of the final bad frame drops lock.
  relock_drop     = CROSSING_CYCLES * (LOCK_BAD_RESET - 1) + relock_skew + WORDS_PER_FRAME - 1;
  relock_lock     = corner_lock_cycle(relock_drop, relock_skew);
  relock_crc      = corner_reads_between(0, 0, relock_drop, align_latency);
  relock_unlocked = corner_reads_between(0, relock_drop, relock_lock, align_latency);

  // Every lane counter. Every episode has ended long before these reads.
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (lane == relock_lane) corner_expect_lane(lane, relock_crc, 0, 0, 0, relock_unlocked);
    else if (lane == late_lane) corner_expect_lane(lane, 0, 0, late_bcn, late_align, late_unlocked);
    else if (lane == marker_lane) corner_expect_lane(lane, 0, 1, 0, 0, 0);
    else if (lane == bcn_lane) corner_expect_lane(lane, 0, 0, 1, 0, 0);
    else if (lane == crc_lane) corner_expect_lane(lane, 1, 0, 0, 0, 0);
    else corner_expect_lane(lane, 0, 0, 0, 0, 0);
  end
  stop_run();
endtask

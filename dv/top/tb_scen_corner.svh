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

// Equal EM towers for the electron/photon finder and equal 3x3 sums for the
// jet finder, each of which must give exactly one object
function automatic void corner_plateaus();
  corner_clear();
  corner_block(HALO + 4, HALO + 6, 5, 5, 10'd40, 10'd0);
  corner_block(HALO + 1, HALO + 20, 2, 2, 10'd300, 10'd0);
  corner_block(HALO + 10, HALO + 22, 3, 3, 10'd120, 10'd20);
endfunction

// Maxima in the halo next to a smaller core tower, on all four sides
function automatic void corner_halo();
  corner_clear();
  phy.em[HALO-1][HALO+12]     = 10'd900;
  phy.em[HALO][HALO+12]       = 10'd899;
  phy.em[ETA-HALO][HALO+20]   = 10'd900;
  phy.em[ETA-HALO-1][HALO+20] = 10'd899;
  phy.em[HALO+6][HALO-1]      = 10'd900;
  phy.em[HALO+6][HALO]        = 10'd899;
  phy.em[HALO+9][PHI-HALO]    = 10'd900;
  phy.em[HALO+9][PHI-HALO-1]  = 10'd899;
  corner_block(HALO - 2, HALO + 26, 3, 3, 10'd0, 10'd400);
  phy.had[HALO][HALO+27] = 10'd300;
endfunction

// 3x3 sums peaking in the halo row or column next to the core, one on each
// side, each more than a jet window away from the others
function automatic void corner_jet_halo();
  int centre_eta[4];
  int centre_phi[4];
  centre_eta = '{HALO - 1, ETA - HALO, HALO + 5, HALO + 10};
  centre_phi = '{HALO + 6, HALO + 24, HALO - 1, PHI - HALO};
  corner_clear();
  for (int side = 0; side < 4; side++) begin
    corner_block(centre_eta[side] - 1, centre_phi[side] - 1, 3, 3, 10'd40, 10'd20);
    phy.em[centre_eta[side]][centre_phi[side]]  = 10'd200;
    phy.had[centre_eta[side]][centre_phi[side]] = 10'd100;
  end
endfunction

// Saturated front ends in single towers, then in every tower
function automatic void corner_saturated(bit everywhere);
  corner_clear();
  if (everywhere) begin
    corner_block(0, 0, ETA, PHI, '1, '1);
    return;
  end
  phy.em[HALO+5][HALO+16]   = '1;
  phy.had[HALO+11][HALO+25] = '1;
  phy.em[HALO+11][HALO+25]  = 10'd200;
  corner_block(HALO + 13, HALO + 4, 2, 2, 10'd100, 10'd50);
  phy.em[HALO+14][HALO+5] = '1;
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

// CRC errors counted for a lane that takes bad_frames bad frames in a row. The
// read of a crossing sees the words up to phase 0 + ALIGN_LATENCY - 4, and the
// last word of the final bad frame drops lock, so only the reads before that
// word find a locked lane. A lane with skew 0 counts none at ALIGN_LATENCY 30.
function automatic int corner_crc_reads(int skew, int align_latency, int bad_frames);
  int drop_cycle;
  int count;
  drop_cycle = CROSSING_CYCLES * (bad_frames - 1) + skew + WORDS_PER_FRAME - 1;
  count      = 0;
  for (int frame = 0; frame < bad_frames; frame++) begin
    if (CROSSING_CYCLES * frame + align_latency - 4 < drop_cycle) count++;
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

// Reads that find the lane out of LOCKED between the drop and the relock
function automatic int corner_unlocked_reads(int drop_cycle, int lock_cycle, int align_latency);
  int count;
  count = 0;
  for (
      int crossing = 0; CROSSING_CYCLES * crossing + align_latency - 4 < lock_cycle; crossing++
  ) begin
    if (CROSSING_CYCLES * crossing + align_latency - 4 >= drop_cycle) count++;
  end
  return count;
endfunction

// First crossing whose read finds the lane locked again
function automatic int corner_first_locked_read(int lock_cycle, int align_latency);
  int crossing;
  crossing = 0;
  while (CROSSING_CYCLES * crossing + align_latency - 4 < lock_cycle) crossing++;
  return crossing;
endfunction

// Reads of a locked lane that see word 4 but not word 8 of the frame with the
// expected tag, so every crossing reads as an alignment error
function automatic bit corner_reads_mid_frame(int skew, int align_latency);
  return skew + 4 <= align_latency - 4 && align_latency - 4 < skew + WORDS_PER_FRAME - 1;
endfunction

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
task automatic test_corners();
  int late_lane;
  int relock_lane;
  int disabled_lane;
  int crc_reads;
  int align_latency;
  int relock_drop;
  int relock_lock;
  int late_slip;
  int late_skew;
  int late_drop;
  int late_lock;
  int late_first;
  int late_bcn_reads;
  int align_low;
  int align_high;
  longint slip_crossing;
  longint crossings_before;
  longint crossings_after;
  logic [31:0] align_count;

  late_lane     = 2;
  relock_lane   = 6;
  disabled_lane = 9;
  late_slip     = 3;
  if (CORE_ETA < 16 || CORE_PHI < 32) begin
    fail("corners scenario needs the default build");
    return;
  end

  phy.random_skews();
  phy.skew[late_lane]   = 16;
  phy.skew[relock_lane] = 16;
  reg_write(READOUT_WINDOW_ADDR, 32'h5);
  reg_write(LANE_ENABLE0_ADDR, ~(32'd1 << disabled_lane));
  write_trig(0);
  start_crossings(64);
  start_run();
  check_lanes_locked();
  ro.ready_percent          = 60;
  timing.accept_denominator = 12;
  timing.accepts_on         = 1;

  // Directed tower patterns
  phy.hold_towers           = 1;
  corner_plateaus();
  wait_crossings(6);
  corner_halo();
  wait_crossings(6);
  corner_jet_halo();
  wait_crossings(6);
  corner_saturated(0);
  wait_crossings(6);
  corner_saturated(1);
  wait_crossings(4);
  phy.hold_towers             = 0;

  // Lane errors of every kind, a CRC failure with relock, a lane made late
  phy.crc_faults[relock_lane] = LOCK_BAD_RESET;
  phy.marker_faults[11]       = 1;
  phy.bcn_faults[13]          = 1;
  phy.crc_faults[15]          = 1;
  phy.slip_words[late_lane]   = late_slip;
  while (phy.slip_words[late_lane] != 0) @(posedge clk_i);
  slip_crossing = timing.crossings;
  wait_crossings(60);
  check_lanes_locked();

  // Readout windows across the latency-buffer wrap
  corner_wrap_accept(SEQ_COUNT - 1);
  corner_wrap_accept(SEQ_COUNT - 2);

  timing.accepts_on = 0;
  drain_readout();
  check_readout_counters(0);
  align_latency = int'(timing.active.align_latency);

  // Relocking lane
  crc_reads = corner_crc_reads(phy.skew[relock_lane], align_latency, LOCK_BAD_RESET);
  relock_drop   = CROSSING_CYCLES * (LOCK_BAD_RESET - 1) + phy.skew[relock_lane] + WORDS_PER_FRAME - 1;
  relock_lock = corner_lock_cycle(relock_drop, phy.skew[relock_lane]);
  reg_expect(lane_reg(relock_lane, LANE_CRC_OFS), 32'(crc_reads));
  reg_expect(lane_reg(relock_lane, LANE_UNLOCKED_OFS), 32'(corner_unlocked_reads(
             relock_drop, relock_lock, align_latency)));

  // Late lane
  // The slip leaves every frame framed in LOCKED misaligned, and their tag
  // (0xA5, from words 0 and 1) never matches. Lock drops on the LOCK_BAD-th of
  // them unless BCN_ERR_LIMIT crossing-number errors are read first.
  late_skew = phy.skew[late_lane];
  late_drop = CROSSING_CYCLES * (LOCK_BAD_RESET - 1) + late_skew - late_slip + WORDS_PER_FRAME - 1;
  late_lock = corner_lock_cycle(late_drop, late_skew);
  late_first = corner_first_locked_read(late_lock, align_latency);
  late_bcn_reads = 0;
  for (
      int crossing = 0; CROSSING_CYCLES * crossing + align_latency - 4 < late_drop; crossing++
  ) begin
    late_bcn_reads++;
  end
  if (late_bcn_reads >= BCN_ERR_LIMIT_RESET) fail("late lane drops on crossing-number errors");

  // The read of a crossing falls in the last cycle of the slot two crossings
  // later, and the specification gives no delay from the read to the
  // register. So the count is bounded by the crossings started before and
  // after the register read, with one crossing allowed for the update.
  crossings_before = timing.crossings;
  reg_read(lane_reg(late_lane, LANE_ALIGN_OFS), align_count);
  crossings_after = timing.crossings;
  if (corner_reads_mid_frame(late_skew, align_latency)) begin
    align_low  = int'(crossings_before - slip_crossing) - 3 - late_first;
    align_high = int'(crossings_after - slip_crossing) - 1 - late_first;
  end else begin
    align_low  = 0;
    align_high = 0;
  end
  note($sformatf(
       "late lane: locked again at read %0d after the slip, LANE_ALIGN %0d in %0d to %0d",
       late_first,
       align_count,
       align_low,
       align_high
       ));
  if (align_count < align_low || align_count > align_high) begin
    fail($sformatf(
         "lane %0d LANE_ALIGN is %0d, expected %0d to %0d",
         late_lane,
         align_count,
         align_low,
         align_high
         ));
  end
  reg_expect(lane_reg(late_lane, LANE_STATUS_OFS), 32'd2);

  // Single faults
  reg_expect(lane_reg(11, LANE_MARKER_OFS), 32'd1);
  reg_expect(lane_reg(11, LANE_CRC_OFS), 32'd0);
  lane_counter_at_least(13, LANE_BCN_OFS, 1);
  reg_expect(lane_reg(15, LANE_CRC_OFS), 32'd1);

  // Disabled lane
  for (int offset = int'(LANE_CRC_OFS); offset <= int'(LANE_UNLOCKED_OFS); offset += 4) begin
    reg_expect(lane_reg(disabled_lane, REG_ADDR_W'(offset)), 32'd0);
  end
  stop_run();
endtask

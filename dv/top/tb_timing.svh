// ============================================================================
// tb_timing.svh : timing source and crossing bookkeeping
// ============================================================================

class tb_timing;

  // Values driven in the cycle being prepared
  bit          strobe;
  bit          orbit;
  bit          l1a;
  bit          ecr;
  bit          crossing_start;
  bit          boundary;

  // Settings
  bit          enabled;
  int          orbit_length                    = ORBIT_LENGTH_RESET;
  bit          accepts_on                      = 0;
  int          accept_denominator              = 40;
  int          accept_window                   = 128;
  int          accept_limit                    = 8;

  // One-shot requests
  bit          marker_request;
  bit          accept_request;
  bit          ecr_request;
  bit [2:0]    off_phase_pulses                = '0;
  int          off_phase_at                    = 4;
  bit          combo_on_marker;
  int          strobe_glitch_phase             = -1;
  int          strobe_glitch_count             = 1;
  int          orbit_glitch_bcn                = -1;
  int          phase_delay_request             = 0;
  int          marker_lead_request             = 0;
  bit          markers_off;

  // Planned by crossing index: accepts, and strobe advances that cut that crossing short
  bit          accept_plan        [longint];
  int          advance_plan       [longint];

  // Source strobe phase and the DUT flywheel it is tracked with
  int          phase_hold;
  int          strobe_lead;
  int          strobe_confirm                  = STROBE_CONFIRM_RESET;
  bit          phase_acquired;
  int          dut_phase;
  longint      phase_candidate;
  int          phase_count;
  int          marker_lead;
  int          marker_count;
  longint      strobe_errors;
  longint      orbit_errors;
  longint      phase_moves;
  longint      marker_moves;

  // Model of the crossing counters and run state
  int          phase;
  longint      crossings;
  int          bcn;
  longint      orbit_count;
  int          seq;
  bit          marker_seen;
  run_state_e  state                           = RUN_IDLE;
  bit          copied_in_starting;
  longint      running_since;
  longint      event_count;
  phys_t       shadow;
  phys_t       active;
  tb_reg_model regs;

  // Data labels of the current crossing
  int          data_bcn;
  longint      data_orbit;

  // History by sequence number
  longint      hist_cycle         [SEQ_COUNT];
  int          hist_bcn           [SEQ_COUNT];
  longint      hist_orbit         [SEQ_COUNT];
  int          hist_align         [SEQ_COUNT];
  longint      hist_crossing      [SEQ_COUNT];
  bit          hist_cut           [SEQ_COUNT];

  // Accepts
  longint      accept_history     [        $];
  accept_t     expected           [        $];
  longint      accepts_sent;
  longint      last_taken_cycle;
  longint      close_drops;
  longint      boundaries;
  longint      strobe_glitches;
  longint      orbit_glitches;

  function new(tb_reg_model reg_model);
    regs = reg_model;
    restart();
  endfunction

  function void restart();
    tb_reg_model reset_regs;
    reset_regs         = new();
    enabled            = 0;
    phase              = 0;
    crossings          = 0;
    bcn                = 0;
    orbit_count        = 0;
    seq                = 0;
    marker_seen        = 0;
    marker_request     = 0;
    phase_hold         = 0;
    strobe_lead        = 0;
    phase_acquired     = 0;
    dut_phase          = 0;
    phase_candidate    = -1;
    phase_count        = 0;
    marker_lead        = 0;
    marker_count       = 0;
    accept_request     = 0;
    ecr_request        = 0;
    off_phase_pulses   = '0;
    combo_on_marker    = 0;
    markers_off        = 0;
    state              = RUN_IDLE;
    copied_in_starting = 0;
    running_since      = 0;
    event_count        = 0;
    shadow             = reset_regs.physics();
    active             = shadow;
    last_taken_cycle   = -1;
    accept_history.delete();
    expected.delete();
    accept_plan.delete();
    advance_plan.delete();
    for (int i = 0; i < SEQ_COUNT; i++) begin
      hist_crossing[i] = -1;
      hist_cut[i]      = 0;
    end
  endfunction

  function void start_command();
    state              = RUN_STARTING;
    copied_in_starting = 0;
    shadow             = regs.physics();
  endfunction

  function void stop_command();
    state = RUN_STOPPING;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle step
  // --------------------------------------------------------------------------
  function void step(longint next_cycle);
    strobe         = 0;
    orbit          = 0;
    l1a            = 0;
    ecr            = 0;
    crossing_start = 0;
    boundary       = 0;
    if (!enabled) return;

    // Source strobe and link frame start, apart once the strobe has been advanced
    if (phase == 0) crossing_start = 1;
    if (phase == (CROSSING_CYCLES - strobe_lead) % CROSSING_CYCLES) begin
      strobe = 1;
    end else if (phase == strobe_glitch_phase) begin
      strobe = 1;
      strobe_glitch_count--;
      if (strobe_glitch_count <= 0) begin
        strobe_glitch_phase = -1;
        strobe_glitch_count = 1;
      end
      strobe_glitches++;
      note($sformatf("strobe glitch at phase %0d", phase));
    end

    // Crossing phase of the DUT as the flywheel rules give it
    if (!phase_acquired) begin
      if (strobe) begin
        phase_acquired = 1;
        dut_phase      = 0;
      end
    end else begin
      dut_phase = (dut_phase == CROSSING_CYCLES - 1) ? 0 : dut_phase + 1;
      if (strobe && dut_phase != 0) off_phase_strobe(next_cycle);
    end
    if (phase_acquired && dut_phase == 0) new_crossing(next_cycle);

    // Marker, accept and event-counter reset outside phase 0, which the DUT must ignore
    if (phase_acquired && off_phase_pulses != 0 && dut_phase == off_phase_at) begin
      orbit            = off_phase_pulses[0];
      l1a              = off_phase_pulses[1];
      ecr              = off_phase_pulses[2];
      off_phase_pulses = '0;
      note($sformatf("orbit %0d, accept %0d, ECR %0d at phase %0d", orbit, l1a, ecr, dut_phase));
    end

    // A delay holds the source phase at 1, so the next strobe comes late
    if (phase_hold > 0) begin
      phase_hold--;
    end else begin
      phase = (phase == CROSSING_CYCLES - 1) ? 0 : phase + 1;
      if (phase == 1 && phase_delay_request > 0) begin
        phase_hold          = phase_delay_request;
        phase_delay_request = 0;
        note($sformatf("strobe phase delayed by %0d cycles", phase_hold));
      end
    end
  endfunction

  function void off_phase_strobe(longint next_cycle);
    strobe_errors++;
    if (phase_candidate >= 0 && next_cycle - phase_candidate == CROSSING_CYCLES) phase_count++;
    else phase_count = 1;
    phase_candidate = next_cycle;
    if (phase_count >= strobe_confirm) begin
      hist_cut[seq]   = 1;
      dut_phase       = 0;
      phase_count     = 0;
      phase_candidate = -1;
      phase_moves++;
      note("crossing phase moves to the delayed strobe");
    end
  endfunction

  function void new_crossing(longint next_cycle);

    // Counters
    if (crossings > 0) begin
      bcn = (bcn + 1 >= orbit_length) ? 0 : bcn + 1;
      seq = (seq + 1) % SEQ_COUNT;
      if (bcn == 0) boundary = 1;
    end
    if (marker_lead_request > 0 && marker_lead == 0 && bcn > marker_lead_request &&
        bcn < orbit_length - marker_lead_request) begin
      marker_lead         = marker_lead_request;
      marker_lead_request = 0;
      marker_count        = 0;
      note($sformatf("orbit marker moved %0d crossings early", marker_lead));
    end
    if (marker_seen && !markers_off && marker_lead == 0 && bcn == 0) orbit = 1;
    if (marker_seen && marker_lead > 0 && bcn == orbit_length - marker_lead) begin
      orbit = 1;
      orbit_errors++;
      marker_count++;
      if (marker_count >= strobe_confirm) begin
        bcn          = 0;
        boundary     = 1;
        marker_lead  = 0;
        marker_count = 0;
        marker_moves++;
        note("orbit marker position confirmed");
      end
    end
    if (marker_request) begin
      orbit          = 1;
      marker_request = 0;
      if (!marker_seen) begin
        marker_seen = 1;
        bcn         = 0;
        boundary    = 1;
      end
    end
    if (orbit_glitch_bcn >= 0 && bcn == orbit_glitch_bcn) begin
      orbit            = 1;
      orbit_glitch_bcn = -1;
      orbit_glitches++;
      orbit_errors++;
      note($sformatf("orbit marker glitch at BCN %0d", bcn));
    end
    if (boundary) begin
      orbit_count = (orbit_count + 1) & 64'hFFFF_FFFF;
      boundaries++;
      on_boundary();
    end

    // Data labels with the active offset
    data_bcn   = bcn - int'(active.bcn_offset);
    data_orbit = orbit_count;
    if (data_bcn < 0) begin
      data_bcn += orbit_length;
      data_orbit = (orbit_count - 1) & 64'hFFFF_FFFF;
    end
    hist_cycle[seq]    = next_cycle;
    hist_bcn[seq]      = data_bcn;
    hist_orbit[seq]    = data_orbit;
    hist_align[seq]    = int'(active.align_latency);
    hist_crossing[seq] = crossings;
    hist_cut[seq]      = 0;

    // The next strobe comes early by the planned amount, so this crossing is cut short
    if (advance_plan.exists(crossings)) begin
      strobe_lead = (strobe_lead + advance_plan[crossings]) % CROSSING_CYCLES;
      note($sformatf("strobe advanced by %0d cycles, link frames %0d cycles behind it",
                     advance_plan[crossings], strobe_lead));
    end

    // Accepts and event-counter reset
    if (combo_on_marker && orbit) begin
      l1a             = 1;
      ecr             = 1;
      combo_on_marker = 0;
      note("accept and event-counter reset with the orbit marker");
    end
    if (accept_plan.exists(crossings)) begin
      l1a = 1;
    end else if (accept_request) begin
      l1a            = 1;
      accept_request = 0;
    end else if (accepts_on && state == RUN_RUNNING && crossings - running_since >= 2) begin
      while (accept_history.size() > 0 && accept_history[0] <= crossings - accept_window) begin
        void'(accept_history.pop_front());
      end
      if (accept_history.size() < accept_limit && $urandom_range(accept_denominator - 1, 0) == 0)
        l1a = 1;
    end
    if (ecr_request) begin
      ecr         = 1;
      ecr_request = 0;
      note("event-counter reset");
    end
    if (ecr) event_count = 0;
    if (l1a) begin
      accept_history.push_back(crossings);
      if (state == RUN_RUNNING) take_accept(next_cycle);
      else note("accept outside RUNNING, expected to be ignored");
    end
    crossings++;
  endfunction

  function void on_boundary();
    case (state)
      RUN_IDLE: active = regs.physics();
      RUN_STARTING: begin
        if (!copied_in_starting) begin
          active             = shadow;
          copied_in_starting = 1;
        end else begin
          state         = RUN_RUNNING;
          running_since = crossings;
          note("run state RUNNING");
        end
      end
      RUN_STOPPING: begin
        state = RUN_IDLE;
        note("run state IDLE");
      end
      default:  ;
    endcase
  endfunction

  function void take_accept(longint next_cycle);
    accept_t accept;

    // Accepts less than a crossing apart, after a cut crossing, lose the second
    if (last_taken_cycle >= 0 && next_cycle - last_taken_cycle < CROSSING_CYCLES) begin
      note($sformatf("accept %0d cycles after the last one taken, expected to be dropped",
                     next_cycle - last_taken_cycle));

      // Queued like an accept that finds no free slot, so the next event's
      // dropped count finds it missing
      accept              = '{default: 0};
      accept.event_number = event_count;
      accept.cycle        = next_cycle;
      expected.push_back(accept);
      event_count = (event_count + 1) & 64'hFFFF_FFFF;
      close_drops++;
      return;
    end
    last_taken_cycle = next_cycle;
    accept.event_number = event_count;
    accept.seq_t        = (seq - int'(active.l1_latency) + SEQ_COUNT) % SEQ_COUNT;
    accept.data_bcn     = hist_bcn[accept.seq_t];
    accept.data_orbit   = hist_orbit[accept.seq_t];
    accept.pre          = int'(active.pre);
    accept.post         = int'(active.post);
    accept.cycle        = next_cycle;

    // Window labels are kept with the accept, because an event that waits
    // long in the derandomizer ends after its rows have been reused.
    for (int record = 0; record <= accept.pre + accept.post; record++) begin
      int row;
      row                         = (accept.seq_t - accept.pre + record + SEQ_COUNT) % SEQ_COUNT;
      accept.window_bcn[record]   = hist_cut[row] ? -1 : hist_bcn[row];
      accept.window_orbit[record] = hist_orbit[row];
    end
    if (hist_crossing[accept.seq_t] < 0 ||
        hist_crossing[accept.seq_t] != crossings - longint'(active.l1_latency)) begin
      fail($sformatf(
           "accept at sequence %0d has no crossing history for sequence %0d", seq, accept.seq_t));
    end
    expected.push_back(accept);
    event_count = (event_count + 1) & 64'hFFFF_FFFF;
    accepts_sent++;
  endfunction

  // Crossing whose data BCN is bcn_value, searched back from the newest
  function int find_crossing(int bcn_value, int depth);
    int index;
    for (int back = 0; back < depth; back++) begin
      index = (seq - back + SEQ_COUNT) % SEQ_COUNT;
      if (hist_crossing[index] >= 0 && hist_bcn[index] == bcn_value) return index;
    end
    return -1;
  endfunction

endclass

// ============================================================================
// tb_lane_receiver.svh : lane receiver at frame level for predictions
// ============================================================================

// A lane starts LOCKED on clean frames. The caller presents every frame end and
// every alignment read of the lane in cycle order, frame ends of a cycle first,
// then calls check_drop for that cycle.
class tb_lane_receiver;

  // Receiver state
  int     state;
  int     good;
  int     bad_run;
  int     bcn_run;
  int     prelock;
  longint kept          [$];
  longint hunt_from;
  longint drop_at;

  // History since the receiver was made
  longint drop_cycle;
  longint hunt_end;
  longint lock_frame;
  int     drops;
  int     locks;
  int     straddles;
  int     prelock_reads;
  longint change_cycle  [$];
  int     change_state  [$];

  function new();
    state         = LANE_LOCKED;
    good          = 0;
    bad_run       = 0;
    bcn_run       = 0;
    prelock       = 0;
    hunt_from     = -1;
    drop_at       = -1;
    drop_cycle    = -1;
    hunt_end      = -1;
    lock_frame    = -1;
    drops         = 0;
    locks         = 0;
    straddles     = 0;
    prelock_reads = 0;
  endfunction

  local function void enter(int next, longint at);
    if (next == state) return;
    state = next;
    if (next == LANE_HUNT) drops++;
    change_cycle.push_back(at);
    change_state.push_back(next);
  endfunction

  // HUNT from the word after cycle at
  local function void hunt(longint at);
    hunt_from  = at + 1;
    bcn_run    = 0;
    drop_cycle = at;
    kept.delete();
    enter(LANE_HUNT, at);
  endfunction

  // --------------------------------------------------------------------------
  // Frame of a crossing, word 0 presented in cycle start, word 8 in cycle at
  // --------------------------------------------------------------------------
  // The first frame whose word 2 is taken in HUNT is the candidate, even when
  // its words 0 and 1 were framed in LOCKED, because the nibble history keeps
  // words of every state. Such a frame is also counted in straddles, for a plan
  // that must start HUNT at a frame end or in a gap.
  function frame_outcome_t frame(longint crossing, longint start, longint at, bit bad,
                                 int lock_good, int lock_bad);
    case (state)
      LANE_HUNT: begin
        if (start < hunt_from && start + 2 >= hunt_from) straddles++;
        if (start + 2 < hunt_from) return OUTCOME_UNFRAMED;
        if (bad) return OUTCOME_REJECTED;
        hunt_end = at;
        good     = 1;
      end
      LANE_VERIFY: begin
        if (bad) begin
          hunt(at);
          return OUTCOME_FELL;
        end
        good++;
      end
      default: begin
        kept.push_back(crossing);
        if (kept.size() > 3) void'(kept.pop_front());
        bad_run = bad ? bad_run + 1 : 0;
        if (bad_run >= lock_bad) begin
          hunt(at);
          return OUTCOME_DROPPED;
        end
        return OUTCOME_KEPT;
      end
    endcase

    // Lock on the LOCK_GOOD-th good frame, the HUNT candidate included
    if (good < lock_good) begin
      enter(LANE_VERIFY, at);
      return OUTCOME_COUNTED;
    end
    bad_run    = 0;
    bcn_run    = 0;
    prelock    = PRELOCK_READS;
    lock_frame = crossing;
    locks++;
    kept.delete();
    kept.push_back(crossing);
    enter(LANE_LOCKED, at);
    return OUTCOME_LOCKED;
  endfunction

  // --------------------------------------------------------------------------
  // Alignment read of a crossing in cycle at, its horizon
  // --------------------------------------------------------------------------
  // delivered is the status of the crossing's slot if one is kept (good, marker
  // or CRC error), and start the cycle of word 0 of its frame
  function int read(longint crossing, longint start, longint at, bit lost, int delivered,
                    int bcn_limit);
    int index;
    index = -1;
    foreach (kept[i]) if (kept[i] == crossing) index = i;
    if (state != LANE_LOCKED) begin
      bcn_run = 0;
      return STATUS_UNLOCKED;
    end
    if (index >= 0) begin
      kept.delete(index);
      bcn_run = 0;
      prelock = 0;
      return delivered;
    end
    if (prelock > 0) begin
      bcn_run = 0;
      prelock--;
      prelock_reads++;
      return STATUS_UNLOCKED;
    end
    if (!lost && start + WORDS_PER_FRAME - 1 > at && start + 4 <= at) begin
      bcn_run = 0;
      return STATUS_ALIGN;
    end

    // The drop follows the word of c + ALIGN_LATENCY - 3, one cycle after the read
    bcn_run++;
    if (bcn_run >= bcn_limit) drop_at = at + 1;
    return STATUS_BCN;
  endfunction

  function void check_drop(longint at);
    if (drop_at == at) hunt(at);
  endfunction

  // --------------------------------------------------------------------------
  // Predicted states
  // --------------------------------------------------------------------------
  // State after the word presented in cycle at
  function int state_at(longint at);
    int result;
    result = LANE_LOCKED;
    foreach (change_cycle[i]) if (change_cycle[i] <= at) result = change_state[i];
    return result;
  endfunction

  // Whether value is the state after some word from cycle first to cycle last
  function bit held(longint first, longint last, int value);
    for (longint at = first; at <= last; at++) if (state_at(at) == value) return 1;
    return 0;
  endfunction

endclass

// ============================================================================
// tb_ro_sink.svh : readout sink with backpressure and event checks
// ============================================================================

class tb_ro_sink;

  // Header field of accepts dropped since the previous event, saturating
  localparam int DROPPED_MAX = 4095;

  tb_timing        timing;

  // Ready pattern
  int              ready_percent         = 100;
  bit              stall                 = 0;
  bit              tready;

  // Event being received
  logic     [63:0] words            [$];

  // Results
  longint          events;
  longint          words_taken;
  longint          dropped_reported;
  longint          busy_cycles;
  longint          first_busy            = -1;
  longint          last_end              = -1;
  bit              busy_now;

  function new(tb_timing source);
    timing = source;
  endfunction

  // Only the record of t (r = PRE) carries the tau words, so the records
  // after it start REC_TAU_WORDS later
  function int record_first(int record, int pre);
    return EVENT_HEADER_WORDS + REC_BASE_WORDS * record + (record > pre ? REC_TAU_WORDS : 0);
  endfunction

  function bit next_ready();
    tready = !stall && ($urandom_range(99, 0) < ready_percent);
    return tready;
  endfunction

  function void reset_core();
    if (words.size() > 0)
      note($sformatf("core reset drops a partial event of %0d words", words.size()));
    words.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Values present at rising edge c
  // --------------------------------------------------------------------------
  function void sample (longint c, logic tvalid, logic ready, logic [63:0] tdata, logic tlast,
                        logic busy);
    busy_now = (busy === 1'b1);
    if (busy !== 1'b0 && busy !== 1'b1) fail("busy_o unknown");
    if (busy_now) begin
      busy_cycles++;
      if (first_busy < 0) first_busy = c;
    end
    if (tvalid !== 1'b0 && tvalid !== 1'b1) fail("ro_tvalid_o unknown");
    if (tvalid === 1'b1 && ready) begin
      $fdisplay(ro_fd, "%0d %016x %0d", c, tdata, tlast);
      words_taken++;
      words.push_back(tdata);
      if (tlast === 1'b1) begin
        last_end = c;
        check_event();
        words.delete();
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Event checks against the accepts the timing source sent
  // --------------------------------------------------------------------------
  function void check_event();
    logic    [63:0] head0;
    logic    [63:0] head1;
    longint         number;
    int             pre;
    int             post;
    int             dropped;
    int             skipped;
    int             length;
    int             seq;
    accept_t        accept;

    events++;
    head0   = words[0];
    head1   = words.size() > 1 ? words[1] : '0;
    number  = longint'(head0[31:0]);
    pre     = int'(head0[49:48]);
    post    = int'(head0[51:50]);
    dropped = int'(head0[63:52]);
    length  = EVENT_HEADER_WORDS + REC_BASE_WORDS * (pre + post + 1) + REC_TAU_WORDS;
    dropped_reported += dropped;

    if (words.size() != length)
      fail($sformatf("event %0d has %0d words, expected %0d", number, words.size(), length));
    if (head0[47:44] !== '0 || head1[63:41] !== '0)
      fail($sformatf("event %0d: header reserved bits", number));

    // Accepts missing before this one were dropped
    skipped = 0;
    while (timing.expected.size() > 0 && timing.expected[0].event_number != number) begin
      void'(timing.expected.pop_front());
      skipped++;
    end
    if (timing.expected.size() == 0) begin
      fail($sformatf("event %0d matches no accept", number));
      return;
    end
    if ((skipped > DROPPED_MAX ? DROPPED_MAX : skipped) != dropped)
      fail($sformatf("event %0d reports %0d dropped, %0d accepts missing", number, dropped, skipped
           ));
    accept = timing.expected.pop_front();

    if (pre != accept.pre || post != accept.post) begin
      fail($sformatf(
           "event %0d window PRE %0d POST %0d, expected %0d %0d",
           number,
           pre,
           post,
           accept.pre,
           accept.post
           ));
    end
    // The labels of crossing t come from its row, never written when a phase
    // move cut that crossing short
    if (accept.window_bcn[accept.pre] >= 0) begin
      if (int'(head0[43:32]) != accept.data_bcn) begin
        fail($sformatf("event %0d data BCN %0d, expected %0d", number, head0[43:32], accept.data_bcn
             ));
      end
      if (longint'(head1[31:0]) != accept.data_orbit) begin
        fail($sformatf(
             "event %0d data orbit %0d, expected %0d", number, head1[31:0], accept.data_orbit));
      end
      if (int'(head1[40:32]) != accept.seq_t) begin
        fail($sformatf("event %0d sequence %0d, expected %0d", number, head1[40:32], accept.seq_t));
      end
    end

    // Record labels, oldest first
    for (int record = 0; record < pre + post + 1 && record <= accept.pre + accept.post &&
                         words.size() == length; record++) begin
      logic [63:0] label;
      logic [63:0] mask_word;
      logic [63:0] flag_word;
      int          first;
      first     = record_first(record, pre);
      label     = words[first];
      mask_word = words[first+REC_FAIL_WORD];
      flag_word = words[first+REC_FLAG_WORD];
      seq       = (accept.seq_t - accept.pre + record + SEQ_COUNT) % SEQ_COUNT;

      // Row of a crossing cut short by a phase move, never written
      if (accept.window_bcn[record] < 0) continue;

      if (int'(label[52:44]) != seq)
        fail($sformatf(
             "event %0d record %0d: sequence %0d, expected %0d", number, record, label[52:44], seq
             ));
      if (int'(label[11:0]) != accept.window_bcn[record]) begin
        fail($sformatf(
             "event %0d record %0d: data BCN %0d, expected %0d",
             number,
             record,
             label[11:0],
             accept.window_bcn[record]
             ));
      end
      if (longint'(label[43:12]) != accept.window_orbit[record]) begin
        fail($sformatf(
             "event %0d record %0d: data orbit %0d, expected %0d",
             number,
             record,
             label[43:12],
             accept.window_orbit[record]
             ));
      end
      if (label[63:53] !== '0 || mask_word[63:36] !== '0 ||
          flag_word[63:REC_FLAG_TAU_SAT_BIT+1] !== '0) begin
        fail($sformatf("event %0d record %0d: reserved bits set", number, record));
      end

      // Tau words of t
      if (record == pre) begin
        for (int word = REC_TAU_WORD; word < RECORD_WORDS; word++) begin
          for (int half = 0; half < 2; half++) begin
            obj_t object;
            object = obj_t'(words[first+word][32*half+:32]);
            if (object.reserved !== '0 || (object != '0 && object.valid !== 1'b1))
              fail($sformatf("event %0d tau word %0d: reserved or valid bit", number, word));
          end
        end
      end
    end
  endfunction

endclass

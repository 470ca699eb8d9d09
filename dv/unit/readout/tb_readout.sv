// ============================================================================
// tb_readout.sv : accept readout unit testbench
// ============================================================================

module tb_readout;

  import dbk_pkg::*;

  // --------------------------------------------------------------------------
  // Test settings
  // --------------------------------------------------------------------------
  localparam int FIRST_XING_CYCLE = 20;
  localparam int ACCEPT_DELAY = 2;
  localparam int RECORD_DELAY = 87;
  localparam int ORBIT_XINGS = 3564;
  localparam int ROWS = LATENCY_ROWS;
  localparam int SLOTS = DERAND_SLOTS;
  localparam int BUSY_FREE = 4;
  localparam int LOST_MAX = 4095;
  localparam int RATE_WINDOW = 128;
  localparam int RATE_LIMIT = 8;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int WINDOW_SPAN = 2;

  // Event layout and back-to-back cycles per event, sink always ready
  localparam int HEADER_WORDS = 2;
  localparam int BASE_WORDS = 20;
  localparam int TAU_WORDS = 8;
  localparam int FULL_WORDS = BASE_WORDS + TAU_WORDS;
  localparam int TAU_SAT_BIT = 6;
  localparam int TABLE_CYCLES[1:3] = '{30, 50, 70};
  localparam int L1_LOW = 16;
  localparam int L1_HIGH = 500;

  typedef enum int {
    ACC_NONE,
    ACC_TARGET,
    ACC_RATE,
    ACC_BURST,
    ACC_PEAK,
    ACC_EVERY
  } acc_mode_e;

  typedef enum int {
    SINK_ALWAYS,
    SINK_NEVER,
    SINK_HALF,
    SINK_RELEASE_AT_ACCEPT,
    SINK_RELEASE_AFTER_ACCEPT
  } sink_mode_e;

  typedef struct {
    int unsigned         event_num;
    int                  t;
    int                  pre;
    int                  post;
    int                  lost;
    bit [MAX_WINDOW-1:0] cut;
    int                  accept_xing;
    int                  accept_cycle;
    int                  first_cycle;
    int                  last_cycle;
    int                  idle_mark;
    int                  not_ready_mark;
    int                  wasted_mark;
    sink_mode_e          sink;
  } event_t;

  typedef struct {
    int cycle;
    int xing;
  } due_t;

  // Events by PRE and POST
  typedef int counts_t[0:WINDOW_SPAN][0:WINDOW_SPAN];

  // --------------------------------------------------------------------------
  // Clock and DUT
  // --------------------------------------------------------------------------
  // Both start high so that the first stimulus edge asserts the reset
  logic                   clk = 1'b1;
  logic                   rst_n = 1'b1;

  logic                   rec_valid;
  record_t                rec;
  logic     [  SEQ_W-1:0] rec_seq;
  logic                   acc_valid;
  logic     [  SEQ_W-1:0] acc_seq;
  logic     [EVENT_W-1:0] acc_event;
  logic                   cfg_commit;
  logic                   cnt_clear;
  reg_req_t               reg_req;
  reg_rsp_t               reg_rsp;
  logic     [ WORD_W-1:0] tdata;
  logic                   tvalid;
  logic                   tlast;
  logic                   tready;
  logic                   busy;

  always #1 clk = ~clk;

  dbk_readout u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rec_valid_i (rec_valid),
      .rec_i       (rec),
      .rec_seq_i   (rec_seq),
      .acc_valid_i (acc_valid),
      .acc_seq_i   (acc_seq),
      .acc_event_i (acc_event),
      .cfg_commit_i(cfg_commit),
      .cnt_clear_i (cnt_clear),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp),
      .ro_tdata_o  (tdata),
      .ro_tvalid_o (tvalid),
      .ro_tlast_o  (tlast),
      .ro_tready_i (tready),
      .busy_o      (busy)
  );

  // --------------------------------------------------------------------------
  // Crossing contents
  // --------------------------------------------------------------------------
  // Tau lists by crossing: empty, all N slots filled, or arbitrary words
  typedef enum int {
    TAUS_EMPTY,
    TAUS_FULL,
    TAUS_MIXED
  } tau_kind_e;

  function automatic tau_kind_e tau_kind(input int x);
    unique case (x % 4)
      0:       return TAUS_EMPTY;
      1:       return TAUS_FULL;
      default: return TAUS_MIXED;
    endcase
  endfunction

  // In a full list, half of the crossings carry one saturated tau
  function automatic logic [31:0] tau_object(input int x, input int i);
    logic sat;
    sat = ((x / 4) % 2 == 0) && (i == (x / 8) % NUM_OBJECTS);
    return {4'h0, 1'b1, 1'(i % 2), sat, 4'(i % CORE_ETA), 5'(i % CORE_PHI), 16'(16 * x + i)};
  endfunction

  function automatic logic tau_sat(input int x);
    logic sat;
    sat = 1'b0;
    if (tau_kind(x) == TAUS_FULL) begin
      for (int i = 0; i < NUM_OBJECTS; i++) begin
        sat |= tau_object(x, i) >> 25;
      end
    end
    return sat;
  endfunction

  function automatic logic [WORD_W-1:0] record_word(input int x, input int w);
    logic [      31:0] mix;
    logic [WORD_W-1:0] taus;
    int                slot;
    if (w == 0) begin
      return {11'h0, SEQ_W'(x % ROWS), 32'(x / ORBIT_XINGS + 7), 12'(x % ORBIT_XINGS)};
    end
    mix = 32'(x) * 32'h9E37_79B1 + 32'(w) * 32'h85EB_CA6B;
    if (tau_kind(x) != TAUS_MIXED && w == BASE_WORDS - 1) begin
      mix[TAU_SAT_BIT] = tau_sat(x);
    end
    if (tau_kind(x) != TAUS_MIXED && w >= BASE_WORDS) begin
      taus = '0;
      for (int h = 0; h < 2; h++) begin
        slot = 2 * (w - BASE_WORDS) + h;
        if (tau_kind(x) == TAUS_FULL && slot < NUM_OBJECTS) begin
          taus[32*h+:32] = tau_object(x, slot);
        end
      end
      return taus;
    end
    return {32'(x), 8'(w), mix[23:0]};
  endfunction

  function automatic record_t record_of(input int x);
    record_t r;
    for (int w = 0; w < RECORD_WORDS; w++) begin
      r[WORD_W*w+:WORD_W] = record_word(x, w);
    end
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Scenario state
  // --------------------------------------------------------------------------
  int                       cycle = 0;
  int                       xing = -1;
  acc_mode_e                acc_mode = ACC_NONE;
  sink_mode_e               sink_mode = SINK_ALWAYS;
  int                       acc_period = 10;
  int                       record_delay = RECORD_DELAY;
  int                       burst_left = 0;
  bit                       reset_request = 1'b0;
  bit                       clear_request = 1'b0;
  bit                       clear_at_accept = 1'b0;
  int                       recent                        [           $];
  int                       pending_acc_cycle = -1;
  int                       acc_xing = 0;
  int unsigned              next_event = 0;
  int                       next_start = FIRST_XING_CYCLE;
  int                       move_length = 0;
  int                       move_percent = 0;
  due_t                     acc_due                       [           $];
  due_t                     write_due                     [           $];

  int                       cfg_l1 = 100;
  int                       cfg_pre = 0;
  int                       cfg_post = 0;
  int                       shadow_l1 = 100;
  int                       shadow_pre = 0;
  int                       shadow_post = 0;
  int                       row_xing                      [        ROWS];
  int                       row_cut                       [        ROWS];

  // --------------------------------------------------------------------------
  // Reference model and scoreboard
  // --------------------------------------------------------------------------
  event_t                   expected                      [           $];
  int                       outstanding = 0;
  int                       lost_since = 0;
  int                       word_index = 0;
  bit                       expected_busy = 1'b0;
  logic        [WORD_W-1:0] stalled_data;
  logic                     stalled_last;
  bit                       stalled = 1'b0;

  int                       errors = 0;
  int                       taken = 0;
  int                       dropped = 0;
  int unsigned              ro_lost = 0;
  int unsigned              ro_events = 0;
  int                       events_checked = 0;
  int                       words_checked = 0;
  int                       busy_cycles = 0;
  int                       same_cycle_frees = 0;
  int                       late_frees = 0;
  int                       wrap_windows = 0;
  int                       copy_collisions = 0;
  int                       clears_with_count = 0;
  int                       max_outstanding = 0;
  // Rate of events queued behind each other, by window length
  int                       idle_total = 0;
  int                       not_ready_total = 0;
  int                       wasted_total = 0;
  bit                       have_previous = 1'b0;
  event_t                   previous;
  int                       ready_pairs                   [1:MAX_WINDOW];
  int                       ready_cycles                  [1:MAX_WINDOW];
  int                       half_pairs                    [1:MAX_WINDOW];
  int                       half_cycles                   [1:MAX_WINDOW];
  int                       burst_first = -1;
  int                       bursts = 0;
  int                       burst_cycles = 0;
  int                       burst_longest = 0;
  int                       acc_taken_at = -1;
  int                       acc_dropped_at = -1;
  int                       moves = 0;
  int                       close_drops = 0;
  int                       close_takes = 0;
  int                       cut_records = 0;
  int                       saturated_takes = 0;
  int                       status_reads = 0;
  int                       tau_empty_events = 0;
  int                       tau_full_events = 0;
  int                       tau_sat_events = 0;
  counts_t                  low_events;
  counts_t                  high_events;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // Record and word of an event word past the header. Every crossing of the
  // window sends words 0 to 19, and crossing t also its tau words 20 to 27.
  function automatic void locate(input event_t e, input int index, output int record,
                                 output int word);
    int offset;
    offset = index - HEADER_WORDS;
    record = 0;
    while (offset >= ((record == e.pre) ? FULL_WORDS : BASE_WORDS)) begin
      offset -= (record == e.pre) ? FULL_WORDS : BASE_WORDS;
      record++;
    end
    word = offset;
  endfunction

  function automatic logic [WORD_W-1:0] expected_word(input event_t e, input int index);
    int record;
    int word;
    if (index == 0) begin
      return {12'(e.lost), 2'(e.post), 2'(e.pre), 4'h0, 12'(e.t % ORBIT_XINGS), 32'(e.event_num)};
    end
    if (index == 1) begin
      return {23'h0, SEQ_W'(e.t % ROWS), 32'(e.t / ORBIT_XINGS + 7)};
    end
    locate(e, index, record, word);
    return record_word(e.t - e.pre + record, word);
  endfunction

  // Bits that come from a record whose crossing was cut short by a phase move
  // are undefined, and so are the header fields taken from crossing t
  function automatic logic [WORD_W-1:0] undefined_bits(input event_t e, input int index);
    int record;
    int word;
    if (index < HEADER_WORDS) begin
      if (!e.cut[e.pre]) begin
        return '0;
      end
      return (index == 0) ? {20'h0, 12'hFFF, 32'h0} : {23'h0, {SEQ_W{1'b1}}, 32'hFFFF_FFFF};
    end
    locate(e, index, record, word);
    return e.cut[record] ? '1 : '0;
  endfunction

  function automatic int event_words(input event_t e);
    return HEADER_WORDS + BASE_WORDS * (e.pre + e.post + 1) + TAU_WORDS;
  endfunction

  // An event is queued behind the one before when its accept was taken no
  // later than the first word of that one. With the sink ready in every
  // cycle, no cycle from the first word of an event to the last word of the
  // event queued behind it may go without a word.
  task automatic measure_rate(input event_t e);
    int length;
    int words;
    int spacing;
    bit queued;
    bit ready;
    length = e.pre + e.post + 1;
    words  = event_words(e);
    if (not_ready_total == e.not_ready_mark && idle_total != e.idle_mark) begin
      fail($sformatf(
           "event %0d: %0d idle cycles inside the event with the sink always ready",
           e.event_num,
           idle_total - e.idle_mark
           ));
    end
    if (wasted_total != e.wasted_mark) begin
      fail($sformatf(
           "event %0d: %0d cycles with the sink ready and no word inside the event",
           e.event_num,
           wasted_total - e.wasted_mark
           ));
    end
    if (have_previous) begin
      queued  = (e.accept_cycle <= previous.first_cycle);
      ready   = (not_ready_total == previous.not_ready_mark);
      spacing = e.last_cycle - previous.last_cycle;
      if (queued && wasted_total != previous.wasted_mark) begin
        fail($sformatf(
             "events %0d and %0d: %0d cycles with the sink ready and no word back to back",
             previous.event_num,
             e.event_num,
             wasted_total - previous.wasted_mark
             ));
      end
      if (queued && ready) begin
        if (idle_total != previous.idle_mark) begin
          fail($sformatf(
               "events %0d and %0d: %0d idle cycles back to back",
               previous.event_num,
               e.event_num,
               idle_total - previous.idle_mark
               ));
        end
        if (spacing != words) begin
          fail($sformatf(
               "events %0d and %0d: last words %0d cycles apart, expected %0d",
               previous.event_num,
               e.event_num,
               spacing,
               words
               ));
        end
        if (previous.pre + previous.post + 1 == length) begin
          ready_pairs[length]++;
          ready_cycles[length] += spacing;
        end
      end
      if (queued && e.sink == SINK_HALF && previous.sink == SINK_HALF &&
          previous.pre + previous.post + 1 == length) begin
        half_pairs[length]++;
        half_cycles[length] += spacing;
      end
    end
    previous      = e;
    have_previous = 1'b1;

    // Bursts of the peak pattern, first word of the first event to last word of the last
    if (acc_mode == ACC_PEAK && e.sink == SINK_HALF) begin
      if (e.accept_xing % RATE_WINDOW == 0) begin
        burst_first = e.first_cycle;
      end else if (e.accept_xing % RATE_WINDOW == RATE_LIMIT - 1 && burst_first >= 0) begin
        bursts++;
        burst_cycles += e.last_cycle - burst_first + 1;
        burst_longest = (e.last_cycle - burst_first + 1 > burst_longest)
            ? e.last_cycle - burst_first + 1 : burst_longest;
        burst_first = -1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      outstanding   = 0;
      lost_since    = 0;
      word_index    = 0;
      expected_busy = 1'b0;
      stalled       = 1'b0;
      ro_lost       = 0;
      ro_events     = 0;
      acc_taken_at  = -1;
      have_previous = 1'b0;
      burst_first   = -1;
      if (tvalid || busy) begin
        fail("readout port active during reset");
      end
    end else begin
      // AXI4-Stream source rules
      if (stalled) begin
        if (!tvalid || tdata !== stalled_data || tlast !== stalled_last) begin
          fail("word changed or withdrawn while stalled");
        end
      end
      stalled      = tvalid && !tready;
      stalled_data = tdata;
      stalled_last = tlast;

      if (busy !== expected_busy) begin
        fail($sformatf("busy %b with %0d slots taken", busy, outstanding));
      end
      busy_cycles += int'(busy);
      idle_total += int'(!tvalid);
      not_ready_total += int'(!tready);
      wasted_total += int'(tready && !tvalid);

      // Words leave first, so a slot freed in this cycle serves an accept below
      if (tvalid && tready) begin
        if (expected.size() == 0) begin
          fail("word with no event expected");
        end else begin
          logic [WORD_W-1:0] want;
          logic [WORD_W-1:0] ignored;
          bit                last;
          want    = expected_word(expected[0], word_index);
          ignored = undefined_bits(expected[0], word_index);
          last    = (word_index == event_words(expected[0]) - 1);
          if (((tdata ^ want) & ~ignored) !== '0 || tlast !== last) begin
            fail($sformatf(
                 "event %0d word %0d: %h last %b, expected %h last %b",
                 expected[0].event_num,
                 word_index,
                 tdata,
                 tlast,
                 want,
                 last
                 ));
          end
          if (word_index == 0) begin
            expected[0].first_cycle    = cycle;
            expected[0].idle_mark      = idle_total;
            expected[0].not_ready_mark = not_ready_total;
            expected[0].wasted_mark    = wasted_total;
            expected[0].sink           = sink_mode;
          end
          words_checked++;
          word_index++;
          if (last) begin
            expected[0].last_cycle = cycle;
            measure_rate(expected[0]);
            expected.pop_front();
            word_index = 0;
            outstanding--;
            events_checked++;
            ro_events++;
            if (acc_valid && outstanding == SLOTS - 1) begin
              same_cycle_frees++;
            end
          end
        end
      end

      // An accept less than a crossing after the last one taken is dropped
      if (acc_valid) begin
        bit spaced;
        spaced = (acc_taken_at < 0) || (cycle - acc_taken_at >= CROSSING_CYCLES);
        if (outstanding < SLOTS && spaced) begin
          event_t    e;
          tau_kind_e kind;
          e.event_num = acc_event;
          e.t         = acc_xing - cfg_l1;
          e.pre       = cfg_pre;
          e.post      = cfg_post;
          e.lost      = lost_since;
          if (lost_since == LOST_MAX) begin
            saturated_takes++;
          end
          e.cut          = '0;
          e.accept_xing  = acc_xing;
          e.accept_cycle = cycle;
          kind           = tau_kind(e.t);
          unique case (kind)
            TAUS_EMPTY: tau_empty_events++;
            TAUS_FULL: begin
              tau_full_events++;
              tau_sat_events += int'(tau_sat(e.t));
            end
            default: ;
          endcase
          if (cfg_l1 == L1_LOW) begin
            low_events[e.pre][e.post]++;
          end else if (cfg_l1 == L1_HIGH) begin
            high_events[e.pre][e.post]++;
          end
          if ((e.t - e.pre) / ROWS != (e.t + e.post) / ROWS) begin
            wrap_windows++;
          end
          for (int i = -e.pre; i <= e.post; i++) begin
            int row;
            row = (e.t + i) % ROWS;
            if (row_cut[row] == e.t + i) begin
              e.cut[i+e.pre] = 1'b1;
              cut_records++;
            end else if (row_xing[row] != e.t + i) begin
              fail($sformatf(
                   "event %0d reads row %0d holding crossing %0d, not %0d",
                   e.event_num,
                   row,
                   row_xing[row],
                   e.t + i
                   ));
            end
          end
          if (acc_dropped_at > acc_taken_at && cycle - acc_dropped_at < CROSSING_CYCLES) begin
            close_takes++;
          end
          expected.push_back(e);
          lost_since = 0;
          outstanding++;
          taken++;
          acc_taken_at = cycle;
          if (outstanding > max_outstanding) begin
            max_outstanding = outstanding;
          end
        end else begin
          lost_since = (lost_since < LOST_MAX) ? lost_since + 1 : LOST_MAX;
          dropped++;
          ro_lost++;
          acc_dropped_at = cycle;
          if (outstanding < SLOTS) begin
            close_drops++;
          end
          if (tvalid && tlast && !tready && sink_mode == SINK_RELEASE_AFTER_ACCEPT) begin
            late_frees++;
          end
        end
      end

      expected_busy = (SLOTS - outstanding) < BUSY_FREE;

      // A clear wins over a count in the same cycle
      if (cnt_clear) begin
        if (acc_valid && outstanding == SLOTS) begin
          clears_with_count++;
        end
        ro_lost   = 0;
        ro_events = 0;
      end
    end
    cycle++;

    // Records come from rising-edge logic, as in dbk_top, because the latency
    // buffer takes its request on the falling edge. Records are written in
    // order, so a shorter delay never skips a crossing.
    rec_valid <= 1'b0;
    if (write_due.size() > 0 && cycle >= write_due[0].cycle) begin
      int x;
      x = write_due[0].xing;
      void'(write_due.pop_front());
      if (rst_n) begin
        if (cycle > pending_acc_cycle && cycle <= pending_acc_cycle + MAX_WINDOW + 1) begin
          copy_collisions++;
        end
        rec_valid <= 1'b1;
        rec       <= record_of(x);
        rec_seq   <= SEQ_W'(x % ROWS);
        row_xing[x%ROWS] = x;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Crossing stimulus, applied before the rising edge of its cycle
  // --------------------------------------------------------------------------
  function automatic bit want_accept(input int x);
    while (recent.size() > 0 && recent[0] <= x - RATE_WINDOW) begin
      void'(recent.pop_front());
    end
    unique case (acc_mode)
      ACC_NONE:   return 1'b0;
      ACC_TARGET: return (recent.size() < RATE_LIMIT) && ($urandom_range(39) == 0);
      ACC_RATE:   return ($urandom_range(acc_period - 1) == 0);
      ACC_EVERY:  return 1'b1;
      ACC_PEAK:   return (x % RATE_WINDOW) < RATE_LIMIT;
      ACC_BURST: begin
        if (burst_left == 0 && $urandom_range(29) == 0) begin
          burst_left = $urandom_range(6, 2);
        end
        if (burst_left > 0) begin
          burst_left--;
          return 1'b1;
        end
        return 1'b0;
      end
      default:    return 1'b0;
    endcase
  endfunction

  // A phase move ends the crossing in progress after move_length cycles. That
  // crossing writes no record, and its accept is still sampled.
  always @(negedge clk) begin
    int length;

    rst_n     <= (cycle >= 6) && !reset_request;
    acc_valid <= 1'b0;
    cnt_clear <= 1'b0;

    if (cycle == next_start) begin
      xing++;
      length = CROSSING_CYCLES;
      if (move_length == 0 && $urandom_range(99) < move_percent) begin
        move_length = $urandom_range(CROSSING_CYCLES - 1, 1);
      end
      if (move_length != 0) begin
        length      = move_length;
        move_length = 0;
        moves++;
        row_cut[xing%ROWS] = xing;
      end
      next_start += length;
      if (length == CROSSING_CYCLES) begin
        write_due.push_back('{cycle: cycle + record_delay, xing: xing});
      end
      if (rst_n && want_accept(xing)) begin
        recent.push_back(xing);
        acc_due.push_back('{cycle: cycle + ACCEPT_DELAY, xing: xing});
        pending_acc_cycle = cycle + ACCEPT_DELAY;
      end
    end

    if (clear_request || (clear_at_accept && cycle == pending_acc_cycle)) begin
      cnt_clear <= 1'b1;
      clear_request   = 1'b0;
      clear_at_accept = 1'b0;
    end

    if (acc_due.size() > 0 && cycle == acc_due[0].cycle) begin
      acc_xing = acc_due[0].xing;
      void'(acc_due.pop_front());
      acc_valid <= 1'b1;
      acc_seq   <= SEQ_W'(acc_xing % ROWS);
      acc_event <= EVENT_W'(next_event);
      next_event++;
    end

    unique case (sink_mode)
      SINK_ALWAYS: tready <= 1'b1;
      SINK_NEVER:  tready <= 1'b0;
      SINK_HALF:   tready <= $urandom_range(1);
      SINK_RELEASE_AT_ACCEPT: begin
        tready <= !(tvalid && tlast) || (cycle == pending_acc_cycle);
      end
      SINK_RELEASE_AFTER_ACCEPT: begin
        tready <= !(tvalid && tlast) || (cycle == pending_acc_cycle + 1);
      end
      default:     tready <= 1'b1;
    endcase
  end

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------
  task automatic reg_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [REG_DATA_W-1:0] data, input logic [3:0] strb,
                            input bit commit, output logic [REG_DATA_W-1:0] rdata, output bit error,
                            output bit answered);
    @(negedge clk);
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= addr;
    reg_req.wdata <= data;
    reg_req.strb  <= strb;
    cfg_commit    <= commit;
    @(negedge clk);
    reg_req.valid <= 1'b0;
    cfg_commit    <= 1'b0;
    answered = 1'b0;
    for (int i = 0; i < 3; i++) begin
      @(posedge clk);
      if (reg_rsp.ready) begin
        if (answered || i != 0) begin
          fail($sformatf("response to %h not exactly one cycle after the request", addr));
        end
        answered = 1'b1;
        rdata    = reg_rsp.rdata;
        error    = reg_rsp.error;
      end
    end
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                           input logic [3:0] strb, input bit expect_error);
    logic [REG_DATA_W-1:0] rdata;
    bit                    error;
    bit                    answered;
    reg_access(1'b1, addr, data, strb, 1'b0, rdata, error, answered);
    if (!answered || error != expect_error) begin
      fail($sformatf("write %h to %h: answered %b error %b", data, addr, answered, error));
    end
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] want);
    logic [REG_DATA_W-1:0] rdata;
    bit                    error;
    bit                    answered;
    reg_access(1'b0, addr, '0, '0, 1'b0, rdata, error, answered);
    if (!answered || error || rdata !== want) begin
      fail($sformatf("read %h: %h error %b, expected %h", addr, rdata, error, want));
    end
  endtask

  task automatic reg_error(input bit write, input logic [REG_ADDR_W-1:0] addr);
    logic [REG_DATA_W-1:0] rdata;
    bit                    error;
    bit                    answered;
    reg_access(write, addr, 32'h0000_0001, 4'hF, 1'b0, rdata, error, answered);
    if (!answered || !error) begin
      fail($sformatf("access to %h: answered %b error %b, expected an error", addr, answered, error
           ));
    end
  endtask

  task automatic reg_ignored(input logic [REG_ADDR_W-1:0] addr);
    logic [REG_DATA_W-1:0] rdata;
    bit                    error;
    bit                    answered;
    reg_access(1'b0, addr, '0, '0, 1'b0, rdata, error, answered);
    if (answered) begin
      fail($sformatf("response to %h outside the readout ranges", addr));
    end
  endtask

  task automatic commit();
    @(negedge clk);
    cfg_commit <= 1'b1;
    @(negedge clk);
    cfg_commit <= 1'b0;
    cfg_l1   = shadow_l1;
    cfg_pre  = shadow_pre;
    cfg_post = shadow_post;
  endtask

  task automatic configure(input int l1, input int pre, input int post);
    reg_write(20'h01180, 32'(l1), 4'hF, 1'b0);
    reg_write(20'h01184, 32'(pre + 4 * post), 4'hF, 1'b0);
    shadow_l1   = l1;
    shadow_pre  = pre;
    shadow_post = post;
    commit();
  endtask

  task automatic run_crossings(input int count);
    int target_xing;
    target_xing = xing + count;
    while (xing < target_xing) begin
      @(posedge clk);
    end
  endtask

  task automatic drain();
    sink_mode = SINK_ALWAYS;
    acc_mode  = ACC_NONE;
    run_crossings(4);
    while (expected.size() != 0) begin
      @(posedge clk);
    end
    run_crossings(2);
  endtask

  // --------------------------------------------------------------------------
  // Register checks
  // --------------------------------------------------------------------------
  task automatic register_checks();
    reg_read(20'h00100, 32'h0000_0010);
    reg_read(20'h00104, 32'h0);
    reg_read(20'h00108, 32'h0);
    reg_read(20'h01180, 32'd100);
    reg_read(20'h01184, 32'h0);

    // Read-only and unmapped addresses inside the ranges
    reg_error(1'b1, 20'h00100);
    reg_error(1'b1, 20'h00104);
    reg_error(1'b1, 20'h00108);
    reg_error(1'b0, 20'h0010C);
    reg_error(1'b1, 20'h001FC);
    reg_error(1'b0, 20'h01188);
    reg_error(1'b0, 20'h011BC);

    // Addresses of other units get no answer
    reg_ignored(20'h000FC);
    reg_ignored(20'h00200);
    reg_ignored(20'h0117C);
    reg_ignored(20'h011C0);

    // L1_LATENCY range and strobes
    reg_write(20'h01180, 32'd15, 4'hF, 1'b1);
    reg_write(20'h01180, 32'd501, 4'hF, 1'b1);
    reg_write(20'h01180, 32'h0000_0000, 4'hF, 1'b1);
    reg_read(20'h01180, 32'd100);
    reg_write(20'h01180, 32'd16, 4'hF, 1'b0);
    reg_read(20'h01180, 32'd16);
    reg_write(20'h01180, 32'd500, 4'hF, 1'b0);
    reg_read(20'h01180, 32'd500);
    reg_write(20'h01180, 32'hFFFF_FE20, 4'h1, 1'b0);
    reg_read(20'h01180, 32'h0000_0120);
    reg_write(20'h01180, 32'h0000_0000, 4'h2, 1'b0);
    reg_read(20'h01180, 32'h0000_0020);
    reg_write(20'h01180, 32'h0000_0105, 4'h1, 1'b1);
    reg_read(20'h01180, 32'h0000_0020);
    reg_write(20'h01180, 32'hFFFF_FE64, 4'hF, 1'b0);
    reg_read(20'h01180, 32'd100);

    // READOUT_WINDOW: PRE + POST at most 2
    reg_write(20'h01184, 32'h0000_0003, 4'hF, 1'b1);
    reg_write(20'h01184, 32'h0000_000C, 4'hF, 1'b1);
    reg_write(20'h01184, 32'h0000_0007, 4'hF, 1'b1);
    reg_write(20'h01184, 32'h0000_0005, 4'hF, 1'b0);
    reg_read(20'h01184, 32'h0000_0005);
    reg_write(20'h01184, 32'hFFFF_FFF8, 4'hF, 1'b0);
    reg_read(20'h01184, 32'h0000_0008);
    reg_write(20'h01184, 32'h0000_0002, 4'h0, 1'b0);
    reg_read(20'h01184, 32'h0000_0008);
    reg_write(20'h01184, 32'h0000_0000, 4'hF, 1'b0);
    shadow_l1   = 100;
    shadow_pre  = 0;
    shadow_post = 0;
  endtask

  // A write that meets the commit cycle stays in the shadow target_xing the next one
  task automatic commit_collision();
    logic [REG_DATA_W-1:0] rdata;
    bit                    error;
    bit                    answered;
    configure(100, 0, 0);
    reg_access(1'b1, 20'h01184, 32'h0000_0005, 4'hF, 1'b1, rdata, error, answered);
    if (!answered || error) begin
      fail("window write in the commit cycle refused");
    end
    shadow_pre  = 1;
    shadow_post = 1;
    acc_mode    = ACC_RATE;
    acc_period  = 4;
    run_crossings(40);
    acc_mode = ACC_NONE;
    drain();
    commit();
    acc_mode = ACC_RATE;
    run_crossings(40);
    drain();
  endtask

  // RO_STATUS at every derandomizer occupancy, one accept at a time with the
  // sink stalled, then an accept that finds no free slot
  task automatic status_by_occupancy();
    int free_slots;
    drain();
    sink_mode = SINK_NEVER;
    for (int k = 0; k <= SLOTS; k++) begin
      free_slots = SLOTS - outstanding;
      reg_read(20'h00100, {26'h0, free_slots < BUSY_FREE, 5'(free_slots)});
      status_reads++;
      acc_mode = ACC_EVERY;
      run_crossings(1);
      acc_mode = ACC_NONE;
      run_crossings(1);
    end
    if (outstanding != SLOTS) begin
      fail($sformatf("%0d slots taken after %0d single accepts", outstanding, SLOTS + 1));
    end
    reg_read(20'h00100, 32'h0000_0020);
    reg_read(20'h00104, ro_lost);
    drain();
    reg_read(20'h00100, 32'h0000_0010);
  endtask

  // More than 4095 accepts dropped in a row, so the header of the next event
  // taken carries the saturated count
  task automatic lost_saturation();
    configure(100, 0, 0);
    sink_mode = SINK_NEVER;
    acc_mode  = ACC_EVERY;
    run_crossings(SLOTS + LOST_MAX + 20);
    acc_mode = ACC_NONE;
    run_crossings(1);
    reg_read(20'h00104, ro_lost);
    reg_read(20'h00100, 32'h0000_0020);
    sink_mode = SINK_ALWAYS;
    acc_mode  = ACC_EVERY;
    run_crossings(40);
    drain();
    reg_read(20'h00104, ro_lost);
  endtask

  // Accepts in every crossing keep the derandomizer full, so events leave
  // back to back, at every window and with the sink always or half ready
  task automatic back_to_back();
    for (int pre = 0; pre <= WINDOW_SPAN; pre++) begin
      for (int post = 0; pre + post <= WINDOW_SPAN; post++) begin
        configure(100, pre, post);
        acc_mode  = ACC_EVERY;
        sink_mode = SINK_ALWAYS;
        run_crossings(300);
        sink_mode = SINK_HALF;
        run_crossings(300);
        drain();
      end
    end
  endtask

  // Every window at the smallest latency with the latest record write and at
  // the largest with the earliest, sink always then half ready
  task automatic window_limits();
    for (int high = 0; high <= 1; high++) begin
      record_delay = high ? RECORD_DELAY - 4 : RECORD_DELAY + 4;
      for (int pre = 0; pre <= WINDOW_SPAN; pre++) begin
        for (int post = 0; pre + post <= WINDOW_SPAN; post++) begin
          configure(high ? L1_HIGH : L1_LOW, pre, post);
          acc_mode   = ACC_RATE;
          acc_period = 2;
          sink_mode  = SINK_ALWAYS;
          run_crossings(60);
          sink_mode = SINK_HALF;
          run_crossings(60);
          drain();
        end
      end
    end
    record_delay = RECORD_DELAY;
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------
  initial begin
    reg_req    = '0;
    cfg_commit = 1'b0;
    tready     = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      row_xing[r] = -ROWS;
      row_cut[r]  = -ROWS;
    end

    if ($bits(record_t) != WORD_W * FULL_WORDS) begin
      fail($sformatf("record of %0d bits, expected %0d words", $bits(record_t), FULL_WORDS));
    end
    for (int length = 1; length <= MAX_WINDOW; length++) begin
      if (HEADER_WORDS + BASE_WORDS * length + TAU_WORDS != TABLE_CYCLES[length]) begin
        fail($sformatf("%0d-crossing event length and rate table disagree", length));
      end
    end

    wait (rst_n === 1'b1 && cycle > 8);
    register_checks();

    // The readout target of the requirements, records written while windows are read
    configure(100, 1, 1);
    record_delay = RECORD_DELAY - 2;
    run_crossings(520);
    sink_mode = SINK_HALF;
    acc_mode  = ACC_TARGET;
    run_crossings(8000);
    if (dropped != 0 || busy_cycles != 0) begin
      fail($sformatf("target run: %0d dropped, %0d busy cycles", dropped, busy_cycles));
    end
    $display("target run: %0d accepts, %0d events, at most %0d slots taken", taken, events_checked,
             max_outstanding);

    // Eight accepts in eight consecutive crossings, every 128 crossings
    acc_mode = ACC_PEAK;
    run_crossings(2000);
    if (dropped != 0 || busy_cycles != 0) begin
      fail($sformatf("peak run: %0d dropped, %0d busy cycles", dropped, busy_cycles));
    end
    $display("peak run: %0d accepts in all, at most %0d slots taken", taken, max_outstanding);
    drain();

    // Accepts in consecutive crossings, overlapping windows
    record_delay = RECORD_DELAY - 3;
    acc_mode     = ACC_BURST;
    sink_mode    = SINK_HALF;
    run_crossings(1500);
    drain();

    // Smallest latency with POST = 2 and the latest record write, sink always ready
    record_delay = RECORD_DELAY + 4;
    configure(L1_LOW, 0, 2);
    acc_mode   = ACC_RATE;
    acc_period = 6;
    sink_mode  = SINK_ALWAYS;
    run_crossings(1200);
    drain();

    // Largest latency with PRE = 2 and an early record write, windows across the row wrap
    record_delay = RECORD_DELAY - 4;
    configure(L1_HIGH, 2, 0);
    acc_mode   = ACC_RATE;
    acc_period = 8;
    sink_mode  = SINK_HALF;
    run_crossings(1200);
    drain();

    back_to_back();
    window_limits();

    // Full derandomizer, drops while busy, recovery
    record_delay = RECORD_DELAY;
    configure(100, 1, 1);
    sink_mode = SINK_NEVER;
    acc_mode  = ACC_EVERY;
    run_crossings(30);
    clear_at_accept = 1'b1;
    run_crossings(3);
    reg_read(20'h00104, ro_lost);
    if (!busy || outstanding != SLOTS || dropped == 0) begin
      fail($sformatf(
           "full derandomizer: busy %b, %0d taken, %0d dropped", busy, outstanding, dropped));
    end
    acc_mode = ACC_NONE;
    run_crossings(300);
    sink_mode = SINK_HALF;
    acc_mode  = ACC_TARGET;
    run_crossings(1500);
    drain();

    // Freed slot and accept in the same cycle, and one cycle late
    sink_mode = SINK_RELEASE_AT_ACCEPT;
    acc_mode  = ACC_EVERY;
    run_crossings(200);
    sink_mode = SINK_RELEASE_AFTER_ACCEPT;
    run_crossings(200);
    drain();

    // Sink never ready for a long time, then random
    sink_mode  = SINK_NEVER;
    acc_mode   = ACC_RATE;
    acc_period = 20;
    run_crossings(600);
    sink_mode = SINK_HALF;
    acc_mode  = ACC_TARGET;
    run_crossings(800);
    drain();

    // A phase move cuts one crossing to 1 to 8 cycles, with accepts in it and
    // on both sides. The accept after the cut comes too close and is dropped.
    configure(100, 1, 1);
    sink_mode = SINK_ALWAYS;
    for (int length = 1; length < CROSSING_CYCLES; length++) begin
      acc_mode    = ACC_EVERY;
      move_length = length;
      run_crossings(3);
      acc_mode = ACC_NONE;
      run_crossings(12);
    end
    drain();
    reg_read(20'h00104, ro_lost);
    if (close_drops != CROSSING_CYCLES - 1) begin
      fail($sformatf("%0d accepts dropped after %0d cut crossings", close_drops, CROSSING_CYCLES - 1
           ));
    end

    // Random phase moves, first with a derandomizer that is seldom full
    configure(100, 0, 0);
    acc_mode     = ACC_RATE;
    acc_period   = 4;
    move_percent = 10;
    run_crossings(2000);
    drain();

    // Then with three-crossing windows, accepts in half the crossings and a
    // full derandomizer
    configure(100, 1, 1);
    sink_mode  = SINK_HALF;
    acc_mode   = ACC_RATE;
    acc_period = 2;
    run_crossings(3000);
    move_percent = 0;
    drain();
    reg_read(20'h00104, ro_lost);

    status_by_occupancy();
    lost_saturation();
    commit_collision();

    // Counters, then clear
    reg_read(20'h00104, ro_lost);
    reg_read(20'h00108, ro_events);
    reg_read(20'h00100, 32'h0000_0010);
    clear_request = 1'b1;
    repeat (2) @(negedge clk);
    reg_read(20'h00104, 32'h0);
    reg_read(20'h00108, 32'h0);

    // Core reset in mid-traffic, then an access in the first cycle after it
    sink_mode = SINK_HALF;
    acc_mode  = ACC_EVERY;
    run_crossings(12);
    reset_request = 1'b1;
    repeat (5) @(negedge clk);
    reset_request = 1'b0;
    acc_mode      = ACC_NONE;
    cfg_l1        = 100;
    cfg_pre       = 0;
    cfg_post      = 0;
    shadow_l1     = 100;
    shadow_pre    = 0;
    shadow_post   = 0;
    reg_read(20'h00100, 32'h0000_0010);
    reg_read(20'h01180, 32'd100);
    run_crossings(120);
    acc_mode = ACC_TARGET;
    run_crossings(600);
    drain();
    reg_read(20'h00108, ro_events);

    $display("accepts %0d, dropped %0d, events %0d, words %0d", taken, dropped, events_checked,
             words_checked);
    for (int length = 1; length <= MAX_WINDOW; length++) begin
      $display(
          "%0d-crossing windows: %0d back-to-back pairs, sink always ready, %0d cycles per event (%0d words); sink half ready %0d pairs, %0d cycles per event",
          length, ready_pairs[length],
          (ready_pairs[length] == 0) ? 0 : ready_cycles[length] / ready_pairs[length],
          EVENT_HEADER_WORDS + REC_BASE_WORDS * length + REC_TAU_WORDS, half_pairs[length],
          (half_pairs[length] == 0) ? 0 : half_cycles[length] / half_pairs[length]);
      if (ready_pairs[length] < 20 || half_pairs[length] < 20) begin
        fail($sformatf("%0d back-to-back pairs of %0d-crossing windows", ready_pairs[length], length
             ));
      end
      if (ready_cycles[length] != TABLE_CYCLES[length] * ready_pairs[length]) begin
        fail($sformatf(
             "%0d-crossing windows: %0d cycles over %0d pairs, expected %0d per event",
             length,
             ready_cycles[length],
             ready_pairs[length],
             TABLE_CYCLES[length]
             ));
      end
    end
    for (int pre = 0; pre <= WINDOW_SPAN; pre++) begin
      for (int post = 0; pre + post <= WINDOW_SPAN; post++) begin
        $display("PRE %0d POST %0d: %0d events at L1_LATENCY %0d, %0d at %0d", pre, post,
                 low_events[pre][post], L1_LOW, high_events[pre][post], L1_HIGH);
        if (low_events[pre][post] < 10 || high_events[pre][post] < 10) begin
          fail($sformatf("PRE %0d POST %0d: too few events at the latency limits", pre, post));
        end
      end
    end
    $display("events of crossings with an empty tau list %0d, a full list %0d, a saturated tau %0d",
             tau_empty_events, tau_full_events, tau_sat_events);
    $display("peak bursts of eight events, sink half ready: %0d, mean %0d cycles, longest %0d",
             bursts, (bursts == 0) ? 0 : burst_cycles / bursts, burst_longest);
    $display("same-cycle frees %0d, late frees %0d, windows across the wrap %0d", same_cycle_frees,
             late_frees, wrap_windows);
    $display("record writes during a window copy %0d, clears with a drop %0d", copy_collisions,
             clears_with_count);
    $display("phase moves %0d, close accepts dropped %0d, taken after a close drop %0d", moves,
             close_drops, close_takes);
    $display("records of cut crossings read %0d", cut_records);
    $display("events taken with the dropped count saturated %0d, RO_STATUS reads %0d",
             saturated_takes, status_reads);
    if (same_cycle_frees == 0 || late_frees == 0 || wrap_windows == 0 || copy_collisions == 0 ||
        clears_with_count == 0 || close_takes == 0 || cut_records == 0 || saturated_takes == 0 ||
        status_reads != SLOTS + 1 || bursts == 0 || tau_empty_events == 0 ||
        tau_full_events == 0 || tau_sat_events == 0 || tau_sat_events == tau_full_events) begin
      fail("a directed case was never reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("watchdog: %0d cycles", cycle);
    $display("TEST FAILED");
    $fatal(1);
  end

endmodule

// ============================================================================
// tb_out_fmt.sv : output formatter unit testbench
// ============================================================================

module tb_out_fmt;

  import dbk_pkg::*;

  // --------------------------------------------------------------------------
  // Test settings
  // --------------------------------------------------------------------------
  localparam int START_DELAY  = 26;
  localparam int NUM_XINGS    = 2400;
  localparam int RESET_XING   = 1200;
  localparam int FIRST_CYCLE  = 12;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_CYCLES   = NUM_XINGS * CROSSING_CYCLES + 400;
  localparam int WINDOW_FIRST = START_DELAY - 11;
  localparam int WINDOW_LAST  = START_DELAY - 3;
  localparam int SLOTS        = 56;
  localparam int LANES        = NUM_OUT_LANES;
  localparam int FRAME_WORDS  = WORDS_PER_FRAME;
  localparam int REC_WORDS    = 28;

  typedef logic [63:0] word_t;
  typedef word_t frame_t[LANES][FRAME_WORDS];
  typedef word_t record_words_t[REC_WORDS];

  // --------------------------------------------------------------------------
  // Clock and DUT
  // --------------------------------------------------------------------------
  // Both start high so that the first stimulus edge asserts the reset
  logic                           clk = 1'b1;
  logic                           rst_n = 1'b1;

  logic                           rows_first;
  xing_tag_t                      rows_tag;
  lane_mask_t                     rows_fail;
  logic                           jet_valid;
  obj_t       [  NUM_OBJECTS-1:0] jet_list;
  logic                           eg_valid;
  obj_t       [  NUM_OBJECTS-1:0] eg_list;
  logic                           tau_valid;
  obj_t       [  NUM_OBJECTS-1:0] tau_list;
  logic                           sums_valid;
  sums_t                          sums;
  logic                           out_valid;
  logic                           out_first;
  lane_word_t [NUM_OUT_LANES-1:0] out_data;
  logic                           rec_valid;
  record_t                        rec;
  logic       [        SEQ_W-1:0] rec_seq;

  always #1 clk = ~clk;

  dbk_out_fmt #(
      .START_DELAY(START_DELAY)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rows_first_i    (rows_first),
      .rows_tag_i      (rows_tag),
      .rows_fail_i     (rows_fail),
      .jet_sort_valid_i(jet_valid),
      .jet_list_i      (jet_list),
      .eg_sort_valid_i (eg_valid),
      .eg_list_i       (eg_list),
      .tau_sort_valid_i(tau_valid),
      .tau_list_i      (tau_list),
      .sums_valid_i    (sums_valid),
      .sums_i          (sums),
      .out_valid_o     (out_valid),
      .out_first_o     (out_first),
      .out_data_o      (out_data),
      .rec_valid_o     (rec_valid),
      .rec_o           (rec),
      .rec_seq_o       (rec_seq)
  );

  // --------------------------------------------------------------------------
  // Crossing contents and schedule
  // --------------------------------------------------------------------------
  xing_tag_t                    x_tag               [ NUM_XINGS];
  lane_mask_t                   x_fail              [ NUM_XINGS];
  obj_t       [NUM_OBJECTS-1:0] x_jets              [ NUM_XINGS];
  obj_t       [NUM_OBJECTS-1:0] x_egs               [ NUM_XINGS];
  obj_t       [NUM_OBJECTS-1:0] x_taus              [ NUM_XINGS];
  sums_t                        x_sums              [ NUM_XINGS];
  int                           x_first             [ NUM_XINGS];
  bit                           x_kept              [ NUM_XINGS];
  bit                           x_rec               [ NUM_XINGS];

  int                           first_at            [MAX_CYCLES];
  int                           jet_at              [MAX_CYCLES];
  int                           eg_at               [MAX_CYCLES];
  int                           tau_at              [MAX_CYCLES];
  int                           sums_at             [MAX_CYCLES];

  int                           reset_at;
  int                           release_at;
  int                           cycle = 0;
  int                           errors = 0;
  int                           frames_checked = 0;
  int                           records_checked = 0;
  int                           full_lists = 0;
  int                           empty_lists = 0;
  int                           tau_sat_only = 0;

  function automatic obj_t random_object();
    obj_t object;
    object = '0;
    if ($urandom_range(4) != 0) begin
      object.et       = ($urandom_range(15) == 0) ? 16'hFFFF : 16'($urandom);
      object.phi      = OBJ_PHI_W'($urandom_range(CORE_PHI - 1));
      object.eta      = OBJ_ETA_W'($urandom_range(CORE_ETA - 1));
      object.sat      = ($urandom_range(19) == 0);
      object.iso      = $urandom_range(1);
      object.valid    = 1'b1;
      // Garbage in the reserved field must not reach the frame
      object.reserved = ($urandom_range(9) == 0) ? 4'($urandom) : 4'h0;
    end
    return object;
  endfunction

  // Valid, not saturated, and different in every field from its neighbours
  function automatic obj_t distinct_object(input int i, input int kind);
    obj_t object;
    object       = '0;
    object.et    = 16'(16'hF000 - 16'(256 * kind) - 16'(i));
    object.phi   = OBJ_PHI_W'((i + kind) % CORE_PHI);
    object.eta   = OBJ_ETA_W'((NUM_OBJECTS - 1 - i) % CORE_ETA);
    object.iso   = (kind != 1) && (i % 2 == 0);
    object.valid = 1'b1;
    return object;
  endfunction

  // Crossings 3 to 8: every field at its largest value, every field clear,
  // then the last lane and the last cluster alone, the first jet alone, the
  // last tau alone and saturated, and the first tau alone and not saturated.
  // Crossings 9 to 11: N distinct taus beside saturated jets and clusters, N
  // distinct taus with one saturated in the middle, and no tau beside full
  // jet and cluster lists.
  function automatic void directed_crossing(input int n);
    obj_t full;
    full          = '1;
    full.phi      = OBJ_PHI_W'(CORE_PHI - 1);
    full.eta      = OBJ_ETA_W'(CORE_ETA - 1);
    if (n < 3 || n > 11) begin
      return;
    end
    x_sums[n] = (n == 3) ? '1 : '0;
    x_fail[n] = (n == 3) ? '1 : '0;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      x_jets[n][i] = (n == 3) ? full : '0;
      x_egs[n][i]  = (n == 3) ? full : '0;
      x_taus[n][i] = (n == 3) ? full : '0;
    end
    if (n == 7) begin
      x_taus[n][NUM_OBJECTS-1] = full;
    end
    if (n == 8) begin
      x_taus[n][0]          = full;
      x_taus[n][0].sat      = 1'b0;
      x_taus[n][0].reserved = '0;
    end
    if (n == 5) begin
      x_fail[n][NUM_LANES-1]   = 1'b1;
      x_egs[n][NUM_OBJECTS-1]  = full;
    end
    if (n == 6) begin
      x_jets[n][0]          = full;
      x_jets[n][0].reserved = '0;
    end
    if (n >= 5) begin
      x_egs[n][NUM_OBJECTS-1].sat = (n == 5);
      x_jets[n][0].sat            = (n == 6);
    end
    if (n >= 9) begin
      for (int i = 0; i < NUM_OBJECTS; i++) begin
        x_taus[n][i]     = distinct_object(i, 3);
        x_jets[n][i]     = distinct_object(i, 1);
        x_egs[n][i]      = distinct_object(i, 2);
        x_taus[n][i].sat = (n == 10) && (i == NUM_OBJECTS / 2);
        x_jets[n][i].sat = (n == 9) && (i == NUM_OBJECTS - 1);
        x_egs[n][i].sat  = (n == 9) && (i == 0);
      end
      if (n == 11) begin
        x_taus[n] = '0;
      end
    end
  endfunction

  function automatic void make_crossing(input int n);
    x_tag[n].bcn   = BCN_W'($urandom);
    x_tag[n].orbit = $urandom;
    x_tag[n].seq   = SEQ_W'(n);
    x_fail[n]      = '0;
    if ($urandom_range(7) == 0) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        x_fail[n][l] = ($urandom_range(3) == 0);
      end
    end
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      x_jets[n][i] = random_object();
      x_egs[n][i]  = random_object();
      x_taus[n][i] = random_object();
    end
    x_sums[n].et     = 16'($urandom);
    x_sums[n].ht     = 16'($urandom);
    x_sums[n].ex     = 16'($urandom);
    x_sums[n].ey     = 16'($urandom);
    x_sums[n].et_sat = ($urandom_range(9) == 0);
    x_sums[n].ht_sat = ($urandom_range(9) == 0);
    x_sums[n].ex_sat = ($urandom_range(9) == 0);
    x_sums[n].ey_sat = ($urandom_range(9) == 0);
    directed_crossing(n);
  endfunction

  function automatic void place(ref int at[MAX_CYCLES], input int when, input int n);
    if (when < MAX_CYCLES && (n >= RESET_XING || when < reset_at)) begin
      at[when] = n;
    end
  endfunction

  initial begin
    int restart;
    for (int c = 0; c < MAX_CYCLES; c++) begin
      first_at[c] = -1;
      jet_at[c]   = -1;
      eg_at[c]    = -1;
      tau_at[c]   = -1;
      sums_at[c]  = -1;
    end

    // The reset lands just after a frame ends, with three crossings in flight
    reset_at   = FIRST_CYCLE + CROSSING_CYCLES * (RESET_XING - 4) + START_DELAY + FRAME_WORDS;
    release_at = reset_at + RESET_CYCLES;
    restart    = release_at;

    for (int n = 0; n < NUM_XINGS; n++) begin
      make_crossing(n);
      if (n < RESET_XING) begin
        x_first[n] = FIRST_CYCLE + CROSSING_CYCLES * n;
        x_kept[n]  = (x_first[n] + START_DELAY + FRAME_WORDS - 1 < reset_at);
        x_rec[n]   = (x_first[n] + START_DELAY - 1 < reset_at);
        if (x_first[n] >= reset_at) begin
          continue;
        end
      end else begin
        x_first[n] = restart + CROSSING_CYCLES * (n - RESET_XING);
        x_kept[n]  = (x_first[n] + START_DELAY + FRAME_WORDS < MAX_CYCLES);
        x_rec[n]   = x_kept[n];
      end
      if (x_first[n] >= MAX_CYCLES) begin
        continue;
      end
      first_at[x_first[n]] = n;
      place(jet_at, x_first[n] + $urandom_range(WINDOW_LAST, WINDOW_FIRST), n);
      place(eg_at, x_first[n] + $urandom_range(WINDOW_LAST, WINDOW_FIRST), n);
      place(tau_at, x_first[n] + $urandom_range(WINDOW_LAST, WINDOW_FIRST), n);
      place(sums_at, x_first[n] + $urandom_range(WINDOW_LAST, WINDOW_FIRST), n);
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus, applied before the rising edge of its cycle
  // --------------------------------------------------------------------------
  int held = 0;

  always @(negedge clk) begin
    rst_n      <= !((cycle < FIRST_CYCLE - 4) || (cycle >= reset_at && cycle < release_at));
    rows_first <= 1'b0;
    jet_valid  <= 1'b0;
    eg_valid   <= 1'b0;
    tau_valid  <= 1'b0;
    sums_valid <= 1'b0;
    jet_list   <= jet_list;
    eg_list    <= eg_list;
    tau_list   <= tau_list;
    sums       <= sums;
    if (cycle < MAX_CYCLES) begin
      if (first_at[cycle] >= 0) begin
        held = first_at[cycle];
        rows_first <= 1'b1;
      end
      rows_tag  <= x_tag[held];
      rows_fail <= x_fail[held];
      if (jet_at[cycle] >= 0) begin
        jet_valid <= 1'b1;
        jet_list  <= x_jets[jet_at[cycle]];
      end
      if (eg_at[cycle] >= 0) begin
        eg_valid <= 1'b1;
        eg_list  <= x_egs[eg_at[cycle]];
      end
      if (tau_at[cycle] >= 0) begin
        tau_valid <= 1'b1;
        tau_list  <= x_taus[tau_at[cycle]];
      end
      if (sums_at[cycle] >= 0) begin
        sums_valid <= 1'b1;
        sums       <= x_sums[sums_at[cycle]];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference encoding
  // --------------------------------------------------------------------------
  function automatic logic [15:0] ref_crc_bits(input logic [15:0] crc, input word_t data,
                                               input int bits);
    logic feedback;
    for (int b = bits - 1; b >= 0; b--) begin
      feedback = crc[15] ^ data[b];
      crc      = {crc[14:0], 1'b0};
      if (feedback) begin
        crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] object_word(input obj_t object);
    logic [31:0] word;
    word        = '0;
    word[15:0]  = object.et;
    word[20:16] = object.phi;
    word[24:21] = object.eta;
    word[25]    = object.sat;
    word[26]    = object.iso;
    word[27]    = object.valid;
    return word;
  endfunction

  function automatic void ref_record(input int n, output record_words_t words);
    logic jet_sat;
    logic eg_sat;
    logic tau_sat;
    for (int w = 0; w < REC_WORDS; w++) begin
      words[w] = '0;
    end
    words[0][11:0]  = x_tag[n].bcn;
    words[0][43:12] = x_tag[n].orbit;
    words[0][52:44] = x_tag[n].seq;
    for (int l = 0; l < NUM_LANES; l++) begin
      words[1][l] = x_fail[n][l];
    end
    words[2] = {x_sums[n].ey, x_sums[n].ex, x_sums[n].ht, x_sums[n].et};
    jet_sat  = 1'b0;
    eg_sat   = 1'b0;
    tau_sat  = 1'b0;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      words[3+i/2][32*(i%2)+:32]  = object_word(x_jets[n][i]);
      words[11+i/2][32*(i%2)+:32] = object_word(x_egs[n][i]);
      words[20+i/2][32*(i%2)+:32] = object_word(x_taus[n][i]);
      jet_sat |= x_jets[n][i].sat;
      eg_sat |= x_egs[n][i].sat;
      tau_sat |= x_taus[n][i].sat;
    end
    words[19][0] = x_sums[n].et_sat;
    words[19][1] = x_sums[n].ht_sat;
    words[19][2] = x_sums[n].ex_sat;
    words[19][3] = x_sums[n].ey_sat;
    words[19][4] = jet_sat;
    words[19][5] = eg_sat;
    words[19][6] = tau_sat;
  endfunction

  function automatic void ref_frame(input int n, output frame_t frame);
    logic [31:0] slot    [SLOTS];
    logic        any_sat;
    logic [15:0] crc;
    for (int p = 0; p < SLOTS; p++) begin
      slot[p] = '0;
    end
    any_sat = x_sums[n].et_sat | x_sums[n].ht_sat | x_sums[n].ex_sat | x_sums[n].ey_sat;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      slot[i]    = object_word(x_jets[n][i]);
      slot[16+i] = object_word(x_egs[n][i]);
      slot[37+i] = object_word(x_taus[n][i]);
      any_sat |= x_jets[n][i].sat | x_egs[n][i].sat | x_taus[n][i].sat;
    end
    slot[32] = {x_sums[n].ht, x_sums[n].et};
    slot[33] = {x_sums[n].ey, x_sums[n].ex};
    slot[34] = {28'h0, x_sums[n].ey_sat, x_sums[n].ex_sat, x_sums[n].ht_sat, x_sums[n].et_sat};
    for (int l = 0; l < NUM_LANES; l++) begin
      if (l < 32) begin
        slot[35][l] = x_fail[n][l];
      end else begin
        slot[36][l-32] = x_fail[n][l];
      end
    end
    for (int k = 0; k < LANES; k++) begin
      frame[k][0] = {12'h5CA, 2'(k), x_tag[n].bcn, x_tag[n].orbit, |x_fail[n], any_sat, 4'h0};
      for (int w = 1; w <= 7; w++) begin
        frame[k][w] = {slot[14*k+2*(w-1)+1], slot[14*k+2*(w-1)]};
      end
      crc = 16'hFFFF;
      for (int w = 0; w <= 7; w++) begin
        crc = ref_crc_bits(crc, frame[k][w], 64);
      end
      frame[k][8] = {crc, 48'h0};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------
  function automatic void count_taus(input int n);
    int valid_taus;
    bit other_sat;
    valid_taus = 0;
    other_sat  = x_sums[n].et_sat | x_sums[n].ht_sat | x_sums[n].ex_sat | x_sums[n].ey_sat;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      valid_taus += int'(x_taus[n][i].valid);
      other_sat |= x_jets[n][i].sat | x_egs[n][i].sat;
    end
    full_lists += int'(valid_taus == NUM_OBJECTS);
    empty_lists += int'(x_taus[n] == '0);
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      if (x_taus[n][i].sat && !other_sat) begin
        tau_sat_only++;
        break;
      end
    end
  endfunction

  int     next_frame = 0;
  int     next_record = 0;
  int     frame_xing = -1;
  int     frame_word = FRAME_WORDS;
  frame_t expected;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int next_kept(input int from, input bit record);
    int n = from;
    while (n < NUM_XINGS && !(record ? x_rec[n] : x_kept[n])) begin
      n++;
    end
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_first) begin
        next_frame = next_kept(next_frame, 1'b0);
        if (next_frame >= NUM_XINGS) begin
          fail("frame with no crossing left");
        end else begin
          frame_xing = next_frame;
          next_frame++;
          frame_word = 0;
          ref_frame(frame_xing, expected);
          if (cycle != x_first[frame_xing] + START_DELAY) begin
            fail($sformatf(
                 "crossing %0d frame starts at %0d, expected %0d",
                 frame_xing,
                 cycle,
                 x_first[frame_xing] + START_DELAY
                 ));
          end
        end
      end

      if (frame_word < FRAME_WORDS) begin
        if (!out_valid) begin
          fail($sformatf("crossing %0d word %0d missing", frame_xing, frame_word));
        end
        if (out_first != (frame_word == 0)) begin
          fail($sformatf("crossing %0d first flag on word %0d", frame_xing, frame_word));
        end
        for (int k = 0; k < LANES; k++) begin
          if (out_data[k] !== expected[k][frame_word]) begin
            fail($sformatf(
                 "crossing %0d lane %0d word %0d: %h, expected %h",
                 frame_xing,
                 k,
                 frame_word,
                 out_data[k],
                 expected[k][frame_word]
                 ));
          end
        end
        frame_word++;
        if (frame_word == FRAME_WORDS) begin
          frames_checked++;
        end
      end else if (out_valid) begin
        fail("word outside a frame");
      end

      if (rec_valid) begin
        record_words_t words;
        next_record = next_kept(next_record, 1'b1);
        if (next_record >= NUM_XINGS) begin
          fail("record with no crossing left");
        end else begin
          ref_record(next_record, words);
          // The record leaves one cycle before word 0 of its frame
          if (cycle != x_first[next_record] + START_DELAY - 1) begin
            fail($sformatf("crossing %0d record at cycle %0d", next_record, cycle));
          end
          if (rec_seq !== x_tag[next_record].seq) begin
            fail($sformatf("crossing %0d record sequence %h", next_record, rec_seq));
          end
          for (int w = 0; w < REC_WORDS; w++) begin
            if (rec[64*w+:64] !== words[w]) begin
              fail($sformatf(
                   "crossing %0d record word %0d: %h, expected %h",
                   next_record,
                   w,
                   rec[64*w+:64],
                   words[w]
                   ));
            end
          end
          records_checked++;
          count_taus(next_record);
          next_record++;
        end
      end
    end else begin
      frame_word = FRAME_WORDS;
      if (out_valid || rec_valid) begin
        fail("output during reset");
      end
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  initial begin
    int    expected_frames;
    int    expected_records;
    word_t digits           [2];

    // CRC-16/CCITT check value of "123456789" is 0x29B1
    digits[0] = 64'h3132_3334_3536_3738;
    digits[1] = 64'h39;
    if (ref_crc_bits(ref_crc_bits(16'hFFFF, digits[0], 64), digits[1], 8) != 16'h29B1) begin
      fail("reference CRC does not give the CRC-16/CCITT check value");
    end

    if ($bits(record_t) != 64 * REC_WORDS) begin
      fail($sformatf("record of %0d bits, expected %0d words", $bits(record_t), REC_WORDS));
    end

    wait (cycle == MAX_CYCLES);
    expected_frames  = 0;
    expected_records = 0;
    for (int n = 0; n < NUM_XINGS; n++) begin
      expected_frames += int'(x_kept[n]);
      expected_records += int'(x_rec[n]);
    end
    if (frames_checked != expected_frames) begin
      fail($sformatf("%0d frames seen, %0d expected", frames_checked, expected_frames));
    end
    if (records_checked != expected_records) begin
      fail($sformatf("%0d records seen, %0d expected", records_checked, expected_records));
    end
    $display("records with N taus %0d, with no tau %0d, with only a tau saturated %0d", full_lists,
             empty_lists, tau_sat_only);
    if (full_lists == 0 || empty_lists == 0 || tau_sat_only == 0) begin
      fail("a tau list case was never compared");
    end
    $display("frames checked %0d, records checked %0d, errors %0d", frames_checked,
             records_checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule

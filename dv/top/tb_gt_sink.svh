// ============================================================================
// tb_gt_sink.svh : global-trigger sink, latency and throughput checks
// ============================================================================

class tb_gt_sink;

  // Payload slots of the failed-lane mask and the taus, the last three slots unused
  localparam int MASK_SLOT = 35;
  localparam int TAU_SLOT = 37;
  localparam int NUM_SLOTS = NUM_OUT_LANES * OUT_SLOTS_PER_LANE;

  tb_timing   timing;

  // Frame being received
  bit         in_frame;
  int         word_index;
  longint     frame_cycle;
  lane_word_t words        [NUM_OUT_LANES] [WORDS_PER_FRAME];

  // Sequence checks, active once armed
  bit         armed;
  longint     first_checked                                   = -1;
  longint     last_cycle                                      = -1;
  int         last_bcn                                        = -1;
  longint     last_orbit                                      = -1;
  int         latency                                         = -1;
  int         latency_min                                     = 1 << 30;
  int         latency_max                                     = -1;

  // Recent frames, lane 0 words 0 to 8 first
  out_frame_t recent       [            $];

  // Results
  longint     frames;
  longint     checked;
  lane_mask_t last_mask;
  longint     fail_frames  [    NUM_LANES];

  function new(tb_timing source);
    timing = source;
    for (int lane = 0; lane < NUM_LANES; lane++) fail_frames[lane] = 0;
  endfunction

  function void arm();
    armed      = 1;
    last_cycle = -1;
    for (int lane = 0; lane < NUM_LANES; lane++) fail_frames[lane] = 0;
    note("output checks armed");
  endfunction

  function void reset_core();
    in_frame = 0;
  endfunction

  function void disarm();
    armed = 0;
    note("output checks disarmed");
  endfunction

  // --------------------------------------------------------------------------
  // Values present at rising edge c
  // --------------------------------------------------------------------------
  function void sample (longint c, logic valid, logic first, out_word_t data);
    if (first === 1'b1) begin
      if (in_frame) fail($sformatf("out_first_o at word %0d of a frame", word_index));
      in_frame    = 1;
      word_index  = 0;
      frame_cycle = c;
    end
    if (in_frame) begin
      if (valid !== 1'b1) fail($sformatf("out_valid_o low at word %0d of a frame", word_index));
      for (int lane = 0; lane < NUM_OUT_LANES; lane++) words[lane][word_index] = data[lane];
      word_index++;
      if (word_index == WORDS_PER_FRAME) begin
        in_frame = 0;
        finish_frame();
      end
    end else if (valid !== 1'b0) begin
      fail("out_valid_o high outside a frame");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stored frames
  // --------------------------------------------------------------------------
  // Slot p = 14k + 2(w - 1) + h sits in word w of lane k, half h
  static function logic [31:0] frame_slot(out_frame_t frame, int slot);
    int lane;
    int half;
    int word;
    lane = slot / OUT_SLOTS_PER_LANE;
    half = slot % 2;
    word = (slot % OUT_SLOTS_PER_LANE) / 2 + 1;
    return frame.words[WORDS_PER_FRAME*lane+word][32*half+:32];
  endfunction

  // Both mask slots, lanes beyond NUM_LANES included
  static function logic [63:0] mask_field(out_frame_t frame);
    return {frame_slot(frame, MASK_SLOT + 1), frame_slot(frame, MASK_SLOT)};
  endfunction

  static function lane_mask_t failed_lanes(out_frame_t frame);
    logic [63:0] field;
    field = mask_field(frame);
    return field[NUM_LANES-1:0];
  endfunction

  // Number of recent frames with these labels, the last of them in frame
  function int find_recent(int data_bcn, longint data_orbit, output out_frame_t frame);
    int found;
    found = 0;
    foreach (recent[f]) begin
      if (recent[f].data_bcn == data_bcn && recent[f].data_orbit == data_orbit) begin
        frame = recent[f];
        found++;
      end
    end
    return found;
  endfunction

  // --------------------------------------------------------------------------
  // Checks of a whole frame
  // --------------------------------------------------------------------------
  function void finish_frame();
    string             line;
    logic       [63:0] head;
    logic       [15:0] crc;
    out_frame_t        frame;
    logic       [63:0] field;
    lane_mask_t        mask;

    frames++;
    head             = words[0][0];
    frame.cycle      = frame_cycle;
    frame.data_bcn   = int'(head[49:38]);
    frame.data_orbit = longint'(head[37:6]);
    line             = $sformatf("%0d", frame_cycle);
    for (int lane = 0; lane < NUM_OUT_LANES; lane++) begin
      for (int word = 0; word < WORDS_PER_FRAME; word++) begin
        frame.words[WORDS_PER_FRAME*lane+word] = words[lane][word];
        line = {line, " ", hex64(words[lane][word])};
      end
    end
    $fdisplay(out_fd, "%s", line);

    // Per-lane format
    for (int lane = 0; lane < NUM_OUT_LANES; lane++) begin
      if (words[lane][0][63:52] !== OUT_MARKER)
        fail($sformatf("output lane %0d: bad marker", lane));
      if (words[lane][0][51:50] !== 2'(lane))
        fail($sformatf("output lane %0d: bad lane field", lane));
      if (words[lane][0][49:4] !== head[49:4] || words[lane][0][3:0] !== 4'h0) begin
        fail($sformatf("output lane %0d: word 0 differs from lane 0", lane));
      end
      crc = out_crc(
          {
            words[lane][0],
            words[lane][1],
            words[lane][2],
            words[lane][3],
            words[lane][4],
            words[lane][5],
            words[lane][6],
            words[lane][7]
          }
      );
      if (words[lane][8] !== {crc, 48'h0}) begin
        fail($sformatf("output lane %0d: word 8 %016x, expected CRC %04x", lane, words[lane][8], crc
             ));
      end
    end

    // Tau slots, then zero slots from TAU_SLOT + NUM_OBJECTS to 55
    for (int slot = TAU_SLOT; slot < TAU_SLOT + NUM_OBJECTS; slot++) begin
      obj_t object;
      object = obj_t'(frame_slot(frame, slot));
      if (object.reserved !== '0 || (object != '0 && object.valid !== 1'b1))
        fail($sformatf("output slot %0d: reserved or valid bit of a tau", slot));
    end
    for (int slot = TAU_SLOT + NUM_OBJECTS; slot < NUM_SLOTS; slot++) begin
      if (frame_slot(frame, slot) !== '0) fail($sformatf("output slot %0d not zero", slot));
    end

    // Failed-lane mask
    field = mask_field(frame);
    if (NUM_LANES < 64 && field[63:NUM_LANES] !== '0)
      fail("failed-lane mask bits beyond NUM_LANES");
    mask      = failed_lanes(frame);
    last_mask = mask;
    if (head[5] !== (|mask)) fail("header lane-failed bit differs from the mask");
    for (int lane = 0; lane < NUM_LANES; lane++) if (mask[lane]) fail_frames[lane]++;

    recent.push_back(frame);
    if (recent.size() > 1024) void'(recent.pop_front());
    if (armed) check_sequence(frame.data_bcn, frame.data_orbit);
  endfunction

  // --------------------------------------------------------------------------
  // Throughput and latency
  // --------------------------------------------------------------------------
  function void check_sequence(int data_bcn, longint data_orbit);
    int index;
    int measured;

    if (last_cycle >= 0) begin
      if (frame_cycle - last_cycle != CROSSING_CYCLES) begin
        fail($sformatf("output frames %0d cycles apart", frame_cycle - last_cycle));
      end
      if (data_bcn != (last_bcn + 1) % timing.orbit_length) begin
        fail($sformatf("data BCN %0d follows %0d", data_bcn, last_bcn));
      end
      if (data_orbit != ((data_bcn == 0) ? ((last_orbit + 1) & 64'hFFFF_FFFF) : last_orbit)) begin
        fail($sformatf(
             "data orbit %0d follows %0d at data BCN %0d", data_orbit, last_orbit, data_bcn));
      end
    end
    last_cycle = frame_cycle;
    last_bcn = data_bcn;
    last_orbit = data_orbit;

    index = timing.find_crossing(data_bcn, 16);
    if (index < 0) begin
      fail($sformatf("output frame with data BCN %0d matches no recent crossing", data_bcn));
      return;
    end
    if (timing.hist_orbit[index] != data_orbit) begin
      fail($sformatf(
           "data orbit %0d, crossing was sent as orbit %0d", data_orbit, timing.hist_orbit[index]));
    end
    measured = int'(frame_cycle - (timing.hist_cycle[index] + timing.hist_align[index] +
                                   WORDS_PER_FRAME - 1));
    if (first_checked < 0) first_checked = frame_cycle;
    if (latency < 0) begin
      latency = measured;
      note($sformatf("latency %0d cycles after T0", latency));
    end else if (measured != latency) begin
      fail($sformatf("latency %0d cycles, earlier crossings %0d", measured, latency));
    end
    if (measured < latency_min) latency_min = measured;
    if (measured > latency_max) latency_max = measured;
    if (measured > LATENCY_LIMIT || measured < 0) begin
      fail($sformatf("latency %0d outside 0 to %0d cycles", measured, LATENCY_LIMIT));
    end
    checked++;
  endfunction

endclass

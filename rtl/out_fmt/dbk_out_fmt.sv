// ============================================================================
// dbk_out_fmt.sv : output lane frames and readout record
// ============================================================================

module dbk_out_fmt
  import dbk_pkg::*;
#(
    parameter int START_DELAY = 26
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       rows_first_i,
    input xing_tag_t  rows_tag_i,
    input lane_mask_t rows_fail_i,

    input logic                    jet_sort_valid_i,
    input obj_t  [NUM_OBJECTS-1:0] jet_list_i,
    input logic                    eg_sort_valid_i,
    input obj_t  [NUM_OBJECTS-1:0] eg_list_i,
    input logic                    tau_sort_valid_i,
    input obj_t  [NUM_OBJECTS-1:0] tau_list_i,
    input logic                    sums_valid_i,
    input sums_t                   sums_i,

    output logic                           out_valid_o,
    output logic                           out_first_o,
    output lane_word_t [NUM_OUT_LANES-1:0] out_data_o,

    output logic                rec_valid_o,
    output record_t             rec_o,
    output logic    [SEQ_W-1:0] rec_seq_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int OBJ_W          = $bits(obj_t);
  localparam int OBJ_SLOTS      = OUT_EG_SLOT - OUT_JET_SLOT;
  localparam int OUT_SLOTS      = NUM_OUT_LANES * OUT_SLOTS_PER_LANE;
  localparam int PAYLOAD_WORDS  = WORDS_PER_FRAME - 2;
  localparam int CRC_WORD       = WORDS_PER_FRAME - 1;
  localparam int FRAME_LEAD     = 2;
  localparam int LOAD_DELAY     = START_DELAY - FRAME_LEAD;
  localparam int TAGS_IN_FLIGHT = (LOAD_DELAY + CROSSING_CYCLES - 1) / CROSSING_CYCLES + 1;
  localparam int TAG_PTR_W      = $clog2(TAGS_IN_FLIGHT);
  localparam int TAG_DEPTH      = 2 ** TAG_PTR_W;
  localparam int LANE_IDX_W     = $clog2(NUM_OUT_LANES);
  localparam int FAIL_SLOTS     = 2;
  localparam int SUM_FLAGS      = 4;
  localparam int FLAG_BITS      = REC_FLAG_TAU_SAT_BIT + 1;
  // verilog_format: on

  typedef logic [OBJ_W-1:0] slot_t;

  typedef struct packed {
    xing_tag_t  tag;
    lane_mask_t fail;
  } tag_entry_t;

  // --------------------------------------------------------------------------
  // Crossing tags in flight
  // --------------------------------------------------------------------------
  logic       [LOAD_DELAY-1:0] first_pipe_q;
  logic                        load;
  tag_entry_t                  load_entry;
  logic                        tag_empty;
  logic                        tag_full;
  logic       [   TAG_PTR_W:0] tag_count;
  logic                        unused_tag_count;

  if (LOAD_DELAY == 1) begin : g_pipe_one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_pipe_q <= '0;
      end else begin
        first_pipe_q <= rows_first_i;
      end
    end
  end else begin : g_pipe_many
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_pipe_q <= '0;
      end else begin
        first_pipe_q <= {first_pipe_q[LOAD_DELAY-2:0], rows_first_i};
      end
    end
  end

  assign load = first_pipe_q[LOAD_DELAY-1];

  dbk_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH($bits(tag_entry_t))
  ) u_tag_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rows_first_i),
      .data_i ({rows_tag_i, rows_fail_i}),
      .pop_i  (load),
      .data_o (load_entry),
      .empty_o(tag_empty),
      .full_o (tag_full),
      .count_o(tag_count)
  );

  // Fill level unused
  assign unused_tag_count = ^tag_count;

  // --------------------------------------------------------------------------
  // Result capture
  // --------------------------------------------------------------------------
  obj_t  [NUM_OBJECTS-1:0] jet_list_q;
  obj_t  [NUM_OBJECTS-1:0] eg_list_q;
  obj_t  [NUM_OBJECTS-1:0] tau_list_q;
  sums_t                   sums_q;
  logic                    jet_seen_q;
  logic                    eg_seen_q;
  logic                    tau_seen_q;
  logic                    sums_seen_q;

  always_ff @(posedge clk_i) begin
    if (jet_sort_valid_i) begin
      jet_list_q <= jet_list_i;
    end
    if (eg_sort_valid_i) begin
      eg_list_q <= eg_list_i;
    end
    if (tau_sort_valid_i) begin
      tau_list_q <= tau_list_i;
    end
    if (sums_valid_i) begin
      sums_q <= sums_i;
    end
  end

  // Arrival flags only feed the window assertions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_seen_q  <= 1'b0;
      eg_seen_q   <= 1'b0;
      tau_seen_q  <= 1'b0;
      sums_seen_q <= 1'b0;
    end else begin
      jet_seen_q  <= jet_sort_valid_i || (jet_seen_q && !load);
      eg_seen_q   <= eg_sort_valid_i || (eg_seen_q && !load);
      tau_seen_q  <= tau_sort_valid_i || (tau_seen_q && !load);
      sums_seen_q <= sums_valid_i || (sums_seen_q && !load);
    end
  end

  // --------------------------------------------------------------------------
  // Record assembly
  // --------------------------------------------------------------------------
  function automatic lane_word_t [OBJ_SLOTS/2-1:0] pack_objects(input obj_t [NUM_OBJECTS-1:0] list);
    slot_t [OBJ_SLOTS-1:0] slots;
    obj_t                  object;
    slots = '0;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      object          = list[i];
      object.reserved = '0;
      slots[i]        = object;
    end
    return slots;
  endfunction

  function automatic logic any_sat(input obj_t [NUM_OBJECTS-1:0] list);
    any_sat = 1'b0;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      any_sat |= list[i].sat;
    end
  endfunction

  xing_tag_t                     load_tag;
  lane_word_t [RECORD_WORDS-1:0] record_d;
  lane_word_t [RECORD_WORDS-1:0] record_q;
  logic                          rec_valid_q;

  assign load_tag = load_entry.tag;

  always_comb begin
    record_d = '0;

    record_d[0][REC_BCN_LSB+:BCN_W] = load_tag.bcn;
    record_d[0][REC_ORBIT_LSB+:ORBIT_W] = load_tag.orbit;
    record_d[0][REC_SEQ_LSB+:SEQ_W] = load_tag.seq;

    record_d[REC_FAIL_WORD][NUM_LANES-1:0] = load_entry.fail;

    record_d[REC_SUM_WORD] = {sums_q.ey, sums_q.ex, sums_q.ht, sums_q.et};

    record_d[REC_JET_WORD+:OBJ_SLOTS/2] = pack_objects(jet_list_q);
    record_d[REC_EG_WORD+:OBJ_SLOTS/2] = pack_objects(eg_list_q);
    record_d[REC_TAU_WORD+:OBJ_SLOTS/2] = pack_objects(tau_list_q);

    record_d[REC_FLAG_WORD][SUM_FLAGS-1:0] = {
      sums_q.ey_sat, sums_q.ex_sat, sums_q.ht_sat, sums_q.et_sat
    };
    record_d[REC_FLAG_WORD][REC_FLAG_JET_SAT_BIT] = any_sat(jet_list_q);
    record_d[REC_FLAG_WORD][REC_FLAG_EG_SAT_BIT] = any_sat(eg_list_q);
    record_d[REC_FLAG_WORD][REC_FLAG_TAU_SAT_BIT] = any_sat(tau_list_q);
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      record_q <= record_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= load;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o       = record_q;
  assign rec_seq_o   = record_q[0][REC_SEQ_LSB+:SEQ_W];

  // --------------------------------------------------------------------------
  // Frame words from the record
  // --------------------------------------------------------------------------
  slot_t      [    OUT_SLOTS-1:0]                      slots;
  lane_word_t [NUM_OUT_LANES-1:0][WORDS_PER_FRAME-2:0] frame_words;
  logic                                                header_fail;
  logic                                                header_sat;

  always_comb begin
    slots                          = '0;
    slots[OUT_JET_SLOT+:OBJ_SLOTS] = record_q[REC_JET_WORD+:OBJ_SLOTS/2];
    slots[OUT_EG_SLOT+:OBJ_SLOTS]  = record_q[REC_EG_WORD+:OBJ_SLOTS/2];
    slots[OUT_TAU_SLOT+:OBJ_SLOTS] = record_q[REC_TAU_WORD+:OBJ_SLOTS/2];
    slots[OUT_SUM_SLOT]            = record_q[REC_SUM_WORD][OBJ_W-1:0];
    slots[OUT_SUM_SLOT+1]          = record_q[REC_SUM_WORD][WORD_W-1:OBJ_W];
    slots[OUT_SUM_SLOT+2]          = slot_t'(record_q[REC_FLAG_WORD][SUM_FLAGS-1:0]);
    for (int h = 0; h < FAIL_SLOTS; h++) begin
      slots[OUT_FAIL_SLOT+h] = record_q[REC_FAIL_WORD][h*OBJ_W+:OBJ_W];
    end
  end

  assign header_fail = |record_q[REC_FAIL_WORD];
  assign header_sat  = |record_q[REC_FLAG_WORD][FLAG_BITS-1:0];

  always_comb begin
    for (int k = 0; k < NUM_OUT_LANES; k++) begin
      frame_words[k][0] = '0;
      frame_words[k][0][OUT_HDR_MARKER_LSB+:$bits(OUT_MARKER)] = OUT_MARKER;
      frame_words[k][0][OUT_HDR_LANE_LSB+:LANE_IDX_W] = LANE_IDX_W'(k);
      frame_words[k][0][OUT_HDR_BCN_LSB+:BCN_W] = record_q[0][REC_BCN_LSB+:BCN_W];
      frame_words[k][0][OUT_HDR_ORBIT_LSB+:ORBIT_W] = record_q[0][REC_ORBIT_LSB+:ORBIT_W];
      frame_words[k][0][OUT_HDR_FAIL_BIT] = header_fail;
      frame_words[k][0][OUT_HDR_SAT_BIT] = header_sat;
      for (int w = 1; w <= PAYLOAD_WORDS; w++) begin
        frame_words[k][w] = {
          slots[OUT_SLOTS_PER_LANE*k+2*(w-1)+1], slots[OUT_SLOTS_PER_LANE*k+2*(w-1)]
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Word sequencer and CRC
  // --------------------------------------------------------------------------
  logic                                      emit_q;
  logic       [   WORD_IDX_W-1:0]            word_q;
  logic       [NUM_OUT_LANES-1:0][CRC_W-1:0] crc_q;
  logic                                      out_valid_q;
  logic                                      out_first_q;
  lane_word_t [NUM_OUT_LANES-1:0]            out_data_q;
  lane_word_t [NUM_OUT_LANES-1:0]            word_d;
  logic                                      crc_word;

  assign crc_word = (word_q == WORD_IDX_W'(CRC_WORD));

  always_comb begin
    for (int k = 0; k < NUM_OUT_LANES; k++) begin
      if (crc_word) begin
        word_d[k] = {crc_q[k], {(WORD_W - CRC_W) {1'b0}}};
      end else begin
        word_d[k] = frame_words[k][word_q[$clog2(WORDS_PER_FRAME-1)-1:0]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= 1'b0;
      word_q <= '0;
    end else if (load) begin
      emit_q <= 1'b1;
      word_q <= '0;
    end else if (emit_q) begin
      emit_q <= !crc_word;
      word_q <= word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_q) begin
      for (int k = 0; k < NUM_OUT_LANES; k++) begin
        crc_q[k] <= crc16_word64((word_q == '0) ? CRC_INIT : crc_q[k], word_d[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_data_q  <= '0;
    end else begin
      out_valid_q <= emit_q;
      out_first_q <= emit_q && (word_q == '0);
      out_data_q  <= emit_q ? word_d : '0;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;
  assign out_data_o  = out_data_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  if (LOAD_DELAY < 1) begin : g_bad_delay
    $error("START_DELAY must be at least %0d", FRAME_LEAD + 1);
  end

  if (OUT_TAU_SLOT + OBJ_SLOTS > OUT_SLOTS || OUT_FAIL_SLOT + FAIL_SLOTS > OUT_TAU_SLOT)
  begin : g_bad_slots
    $error("tau slots overlap the failed-lane mask or run past the frame");
  end

  // Each result arrives once per window, after the previous load
  `DBK_ASSERT(jet_once_a, jet_sort_valid_i && !load |-> !jet_seen_q, clk_i, rst_ni)
  `DBK_ASSERT(eg_once_a, eg_sort_valid_i && !load |-> !eg_seen_q, clk_i, rst_ni)
  `DBK_ASSERT(tau_once_a, tau_sort_valid_i && !load |-> !tau_seen_q, clk_i, rst_ni)
  `DBK_ASSERT(sums_once_a, sums_valid_i && !load |-> !sums_seen_q, clk_i, rst_ni)

  // Every result of a crossing is in before its frame is loaded
  `DBK_ASSERT(jet_in_time_a, load |-> jet_seen_q, clk_i, rst_ni)
  `DBK_ASSERT(eg_in_time_a, load |-> eg_seen_q, clk_i, rst_ni)
  `DBK_ASSERT(tau_in_time_a, load |-> tau_seen_q, clk_i, rst_ni)
  `DBK_ASSERT(sums_in_time_a, load |-> sums_seen_q, clk_i, rst_ni)

  // A result belongs to a crossing already in flight
  `DBK_ASSERT(jet_has_xing_a, jet_sort_valid_i |-> !tag_empty, clk_i, rst_ni)
  `DBK_ASSERT(eg_has_xing_a, eg_sort_valid_i |-> !tag_empty, clk_i, rst_ni)
  `DBK_ASSERT(tau_has_xing_a, tau_sort_valid_i |-> !tag_empty, clk_i, rst_ni)
  `DBK_ASSERT(sums_has_xing_a, sums_valid_i |-> !tag_empty, clk_i, rst_ni)

  // Tag queue, never full because it holds one crossing more than can be in
  // flight
  `DBK_ASSERT(tag_no_overflow_a, rows_first_i |-> !tag_full, clk_i, rst_ni)
  `DBK_ASSERT(tag_no_underflow_a, load |-> !tag_empty, clk_i, rst_ni)

  // Frames never overlap
  `DBK_ASSERT(frame_spacing_a, load |-> !emit_q || crc_word, clk_i, rst_ni)

  `DBK_COVER(lane_failed_c, rec_valid_q && header_fail, clk_i, rst_ni)
  `DBK_COVER(results_at_load_c, load && jet_sort_valid_i, clk_i, rst_ni)

  `DBK_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(out_first_known_a, out_first_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(rec_valid_known_a, rec_valid_o, clk_i, rst_ni)
  `DBK_ASSERT(out_data_known_a, out_valid_o |-> !$isunknown(out_data_o), clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_lane_rx.sv : lane framing, frame slots and slot selection
// ============================================================================

module dbk_lane_rx
  import dbk_pkg::*;
  import dbk_link_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  lane_word_t                      data_i,
    input  logic                            enable_i,
    input  logic           [   LIMIT_W-1:0] lock_good_i,
    input  logic           [   LIMIT_W-1:0] lock_bad_i,
    input  logic           [   LIMIT_W-1:0] bcn_limit_i,
    input  logic                            decide_i,
    input  logic           [     TAG_W-1:0] expected_i,
    input  logic                            read_en_i,
    input  logic           [WORD_IDX_W-1:0] read_word_i,
    input  logic                            cnt_clear_i,
    output lane_word_t                      rdata_o,
    output lane_status_e                    status_o,
    output lane_state_e                     state_o,
    output lane_counters_t                  counters_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // verilog_format: off
  localparam int SIDE_WORDS   = MARKER_WORDS - 1;
  localparam int HISTORY_W    = 2;
  localparam int HISTORY_FULL = MARKER_WORDS - 1;
  localparam int CRC_RX_W     = CRC_W - NIBBLE_W;
  localparam int PRELOCK_W    = $clog2(PRELOCK_READS + 1);
  // verilog_format: on

  logic                            in_valid_q;
  lane_word_t                      in_data_q;
  logic           [  NIBBLE_W-1:0] nibble;

  logic           [     CRC_W-1:0] run_crc_q;
  logic           [     CRC_W-1:0] run_crc1_q;
  logic           [     CRC_W-1:0] run_crc2_q;
  logic           [     CRC_W-1:0] run_crc_next;
  logic           [  NIBBLE_W-1:0] nibble1_q;
  logic           [  NIBBLE_W-1:0] nibble2_q;
  logic           [ HISTORY_W-1:0] history_q;

  lane_state_e                     state_q;
  logic                            collect_q;
  logic           [     POS_W-1:0] pos_q;
  logic           [   LIMIT_W-1:0] good_count_q;
  logic           [   LIMIT_W-1:0] bad_count_q;
  logic           [     CRC_W-1:0] crc_q;
  logic           [     CRC_W-1:0] crc64_next;
  logic           [     CRC_W-1:0] crc60_next;
  logic           [  CRC_RX_W-1:0] crc_rx_q;
  logic                            marker_err_q;
  logic           [     TAG_W-1:0] tag_q;
  lane_word_t                      word1_q;
  lane_word_t                      word2_q;
  lane_word_t                      cand0_q;
  lane_word_t                      cand1_q;
  logic                            word_shift;
  logic                            cand_load;

  logic                            framed;
  logic                            hunting;
  logic                            marker_match;
  logic                            frame_end;
  logic                            frame_crc_bad;
  logic                            frame_bad;
  logic                            lock_reached;
  logic                            bad_limit_reached;
  logic                            keep_frame;
  logic                            leave_locked;
  logic           [  NIBBLE_W-1:0] marker_nibble;

  slot_meta_t                      meta_q            [NUM_SLOTS];
  logic           [SLOT_IDX_W-1:0] wslot_q;
  logic           [     ROW_W-1:0] waddr;
  logic           [     ROW_W-1:0] raddr;

  logic                            locked;
  logic                            complete_locked;
  logic           [ NUM_SLOTS-1:0] hit;
  logic                            any_hit;
  logic           [SLOT_IDX_W-1:0] sel_slot;
  logic                            in_progress_hit;
  lane_status_e                    status;
  logic                            deliver;
  logic                            bcn_drop;
  logic           [SLOT_IDX_W-1:0] last_read_slot;
  logic           [ PRELOCK_W-1:0] prelock_q;
  logic                            prelock_read;

  logic           [   LIMIT_W-1:0] bcn_run_q;
  logic           [SLOT_IDX_W-1:0] rd_slot_q;
  logic                            rd_side_q;
  logic                            side_sel_q;
  logic                            side_word1_q;
  lane_word_t                      ram_rdata;
  logic                            rd_hit_q;
  lane_status_e                    status_q;
  logic                            status_new_q;
  lane_counters_t                  counters_q;

  function automatic logic [ROW_W-1:0] slot_base(input logic [SLOT_IDX_W-1:0] slot);
    slot_base = '0;
    for (int s = 1; s < NUM_SLOTS; s++) begin
      if (slot == SLOT_IDX_W'(s)) slot_base = ROW_W'(s * WORDS_PER_FRAME);
    end
  endfunction

  function automatic logic [LIMIT_W-1:0] sat_inc(input logic [LIMIT_W-1:0] value);
    sat_inc = (value == '1) ? value : value + 1'b1;
  endfunction

  // ==========================================================================
  // Input register
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_data_q <= data_i;
    end
  end

  assign nibble = in_data_q[WORD_W-1-:NIBBLE_W];

  // ==========================================================================
  // Running CRC and nibble history
  // ==========================================================================
  // The running CRC covers every valid word whatever the state. A candidate
  // found in HUNT gets its CRC over words 0 to 2 from the running value before
  // word 0, so no word has to be held back.
  assign run_crc_next = crc16_word64(run_crc_q, in_data_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_crc_q  <= CRC_INIT;
      run_crc1_q <= CRC_INIT;
      run_crc2_q <= CRC_INIT;
      nibble1_q  <= '0;
      nibble2_q  <= '0;
    end else if (in_valid_q) begin
      run_crc_q  <= run_crc_next;
      run_crc1_q <= run_crc_q;
      run_crc2_q <= run_crc1_q;
      nibble1_q  <= nibble;
      nibble2_q  <= nibble1_q;
    end
  end

  // The history runs over every valid word whatever the state and is cleared
  // only when a candidate fails its CRC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (in_valid_q) begin
      if (collect_q && frame_end && frame_bad) begin
        history_q <= '0;
      end else if (history_q != HISTORY_W'(HISTORY_FULL)) begin
        history_q <= history_q + 1'b1;
      end
    end
  end

  // Words 0 and 1 of a candidate may have been taken before the search began,
  // in frame rows of another slot, so the candidate keeps them in registers.
  // The word history holds them from the marker to the last word, and only
  // then are they copied. A candidate found just after a lock drop would
  // otherwise overwrite the words of a delivery still being read.
  assign cand_load  = collect_q && frame_end;
  assign word_shift = in_valid_q && !marker_match && (!collect_q || cand_load);

  always_ff @(posedge clk_i) begin
    if (word_shift) begin
      word1_q <= in_data_q;
      word2_q <= word1_q;
    end
    if (cand_load) begin
      cand0_q <= word2_q;
      cand1_q <= word1_q;
    end
  end

  // ==========================================================================
  // Framing
  // ==========================================================================
  assign framed = (state_q != LANE_HUNT) || collect_q;
  assign hunting = (state_q == LANE_HUNT) && !collect_q;
  assign marker_match  = in_valid_q && hunting && (history_q == HISTORY_W'(HISTORY_FULL)) &&
                         ({nibble2_q, nibble1_q, nibble} == LINK_MARKER);
  always_comb begin
    case (pos_q)
      POS_W'(0): marker_nibble = LINK_MARKER[2*NIBBLE_W+:NIBBLE_W];
      POS_W'(1): marker_nibble = LINK_MARKER[NIBBLE_W+:NIBBLE_W];
      default:   marker_nibble = LINK_MARKER[0+:NIBBLE_W];
    endcase
  end

  assign crc64_next = crc16_word64((pos_q == '0) ? CRC_INIT : crc_q, in_data_q);
  assign crc60_next = crc16_word60(crc_q, in_data_q);

  assign frame_end = in_valid_q && framed && (pos_q == POS_W'(LAST_WORD));
  assign frame_crc_bad = (crc60_next != {crc_rx_q, nibble});
  assign frame_bad = frame_crc_bad || marker_err_q;

  assign lock_reached  = (collect_q && (lock_good_i <= LIMIT_W'(1))) ||
                         ((state_q == LANE_VERIFY) &&
                          ({1'b0, good_count_q} + 1'b1 >= {1'b0, lock_good_i}));
  assign bad_limit_reached = ({1'b0, bad_count_q} + 1'b1 >= {1'b0, lock_bad_i});

  assign keep_frame = frame_end && ((state_q == LANE_LOCKED) || (!frame_bad && lock_reached));
  assign leave_locked  = (state_q == LANE_LOCKED) &&
                         (bcn_drop || (frame_end && frame_bad && bad_limit_reached));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LANE_HUNT;
      collect_q    <= 1'b0;
      pos_q        <= '0;
      good_count_q <= '0;
      bad_count_q  <= '0;
    end else begin
      // Word position
      if (in_valid_q) begin
        if (marker_match) begin
          collect_q <= 1'b1;
          pos_q     <= POS_W'(TAG_WORD_HI);
        end else if (framed) begin
          pos_q <= (pos_q == POS_W'(LAST_WORD)) ? '0 : pos_q + 1'b1;
        end
      end

      // Frame results
      if (frame_end) begin
        collect_q <= 1'b0;
        unique case (state_q)
          LANE_HUNT: begin
            if (frame_bad) begin
              state_q <= LANE_HUNT;
            end else if (lock_reached) begin
              state_q     <= LANE_LOCKED;
              bad_count_q <= '0;
            end else begin
              state_q      <= LANE_VERIFY;
              good_count_q <= LIMIT_W'(1);
            end
          end
          LANE_VERIFY: begin
            if (frame_bad) begin
              state_q <= LANE_HUNT;
            end else if (lock_reached) begin
              state_q     <= LANE_LOCKED;
              bad_count_q <= '0;
            end else begin
              good_count_q <= good_count_q + 1'b1;
            end
          end
          LANE_LOCKED: begin
            if (!frame_bad) begin
              bad_count_q <= '0;
            end else if (bad_limit_reached) begin
              state_q <= LANE_HUNT;
            end else begin
              bad_count_q <= bad_count_q + 1'b1;
            end
          end
          default: state_q <= LANE_HUNT;
        endcase
      end

      // Crossing-number errors drop lock at once, whatever the word in flight
      if (bcn_drop) begin
        state_q   <= LANE_HUNT;
        collect_q <= 1'b0;
        pos_q     <= '0;
      end
    end
  end

  // Frame fields, written before use
  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      if (marker_match) begin
        crc_q        <= run_crc_next ^ crc16_skip3(run_crc2_q ^ CRC_INIT);
        marker_err_q <= 1'b0;
      end else if (framed) begin
        if (pos_q < POS_W'(CRC_WORD_0)) begin
          crc_q <= crc64_next;
        end else begin
          crc_q <= crc60_next;
        end
        if (pos_q == '0) begin
          marker_err_q <= (nibble != marker_nibble);
        end else if (pos_q < POS_W'(MARKER_WORDS)) begin
          marker_err_q <= marker_err_q || (nibble != marker_nibble);
        end
        if (pos_q == POS_W'(TAG_WORD_HI)) begin
          tag_q[TAG_W-1-:NIBBLE_W] <= nibble;
        end
        if (pos_q == POS_W'(TAG_WORD_LO)) begin
          tag_q[NIBBLE_W-1:0] <= nibble;
        end
        if ((pos_q >= POS_W'(CRC_WORD_0)) && (pos_q < POS_W'(LAST_WORD))) begin
          crc_rx_q <= {crc_rx_q[CRC_RX_W-NIBBLE_W-1:0], nibble};
        end
      end
    end
  end

  // ==========================================================================
  // Frame buffer
  // ==========================================================================
  // The marker search writes nothing. A candidate starts with its word 2.
  assign waddr = slot_base(wslot_q) + (framed ? ROW_W'(pos_q) : ROW_W'(SIDE_WORDS));
  assign raddr = slot_base(rd_slot_q) + ROW_W'(read_word_i);

  dbk_ram_1r1w #(
      .DEPTH(BUFFER_ROWS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (in_valid_q && (framed || marker_match)),
      .waddr_i(waddr),
      .wdata_i(in_data_q),
      .re_i   (read_en_i && rd_hit_q),
      .raddr_i(raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_sel_q   <= 1'b0;
      side_word1_q <= 1'b0;
    end else begin
      side_sel_q   <= read_en_i && rd_hit_q && rd_side_q && (read_word_i < WORD_IDX_W'(SIDE_WORDS));
      side_word1_q <= read_word_i[0];
    end
  end

  assign rdata_o         = !side_sel_q ? ram_rdata : (side_word1_q ? cand1_q : cand0_q);

  // ==========================================================================
  // Slot selection
  // ==========================================================================
  // The slot after the write slot holds the oldest frame. It is masked when a
  // frame completes in the decision cycle, because that completion empties it
  // and the next frame may write its word 0 while word 0 is being read.
  assign locked          = (state_q == LANE_LOCKED);
  assign complete_locked = frame_end && locked;

  always_comb begin
    logic [SLOT_IDX_W-1:0] slot;
    hit      = '0;
    any_hit  = 1'b0;
    sel_slot = '0;
    for (int age = 0; age < NUM_SLOTS; age++) begin
      slot = wslot_q + SLOT_IDX_W'(age + 1);
      hit[age] = meta_q[slot].full && (meta_q[slot].tag == expected_i) &&
                 !(complete_locked && (age == 0));
    end
    for (int age = NUM_SLOTS - 1; age >= 0; age--) begin
      if (hit[age]) begin
        any_hit  = 1'b1;
        sel_slot = wslot_q + SLOT_IDX_W'(age + 1);
      end
    end
  end

  assign in_progress_hit = !collect_q && (pos_q > POS_W'(TAG_WORD_LO)) && (tag_q == expected_i);

  always_comb begin
    if (!enable_i) begin
      status = STATUS_DISABLED;
    end else if (!locked) begin
      status = STATUS_UNLOCKED;
    end else if (any_hit && meta_q[sel_slot].marker_err) begin
      status = STATUS_MARKER;
    end else if (any_hit && meta_q[sel_slot].crc_err) begin
      status = STATUS_CRC;
    end else if (any_hit) begin
      status = STATUS_GOOD;
    end else if (prelock_q != '0) begin
      status = STATUS_UNLOCKED;
    end else if (in_progress_hit) begin
      status = STATUS_ALIGN;
    end else begin
      status = STATUS_BCN;
    end
  end

  assign deliver = decide_i && locked && any_hit;
  assign prelock_read = decide_i && locked && !any_hit && (prelock_q != '0);
  assign bcn_drop = decide_i && (status == STATUS_BCN) &&
                    ({1'b0, bcn_run_q} + 1'b1 >= {1'b0, bcn_limit_i});
  assign last_read_slot = deliver ? sel_slot : rd_slot_q;

  // ==========================================================================
  // Slot state
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        meta_q[s] <= '0;
      end
      wslot_q <= '0;
    end else if (leave_locked) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        meta_q[s].full <= 1'b0;
      end
      wslot_q <= last_read_slot + 1'b1;
    end else begin
      if (deliver) begin
        meta_q[sel_slot].full <= 1'b0;
      end
      if (keep_frame) begin
        meta_q[wslot_q] <= '{
            full: 1'b1,
            tag: tag_q,
            marker_err: marker_err_q,
            crc_err: frame_crc_bad,
            side: collect_q
        };
        meta_q[wslot_q+1'b1].full <= 1'b0;
        wslot_q <= wslot_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read state and crossing status
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcn_run_q    <= '0;
      prelock_q    <= PRELOCK_W'(PRELOCK_READS);
      rd_slot_q    <= '0;
      rd_side_q    <= 1'b0;
      rd_hit_q     <= 1'b0;
      status_q     <= STATUS_UNLOCKED;
      status_new_q <= 1'b0;
    end else begin
      status_new_q <= decide_i;
      if (decide_i) begin
        status_q <= status;
        rd_hit_q <= deliver;
        if (deliver) begin
          rd_slot_q <= sel_slot;
          rd_side_q <= meta_q[sel_slot].side;
        end
      end
      if (!locked || leave_locked) begin
        bcn_run_q <= '0;
      end else if (decide_i) begin
        bcn_run_q <= (status == STATUS_BCN) ? sat_inc(bcn_run_q) : '0;
      end

      // Up to PRELOCK_READS crossings whose frames completed before the lock
      // are read in LOCKED. Those frames were never kept, so their reads are
      // unlocked rather than crossing-number errors until the first delivery.
      if (!locked || leave_locked) begin
        prelock_q <= PRELOCK_W'(PRELOCK_READS);
      end else if (deliver) begin
        prelock_q <= '0;
      end else if (prelock_read) begin
        prelock_q <= prelock_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Error counters
  // ==========================================================================
  function automatic logic [COUNTER_W-1:0] count_up(input logic [COUNTER_W-1:0] value,
                                                    input logic hit_status);
    count_up = (hit_status && (value != '1)) ? value + 1'b1 : value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else if (cnt_clear_i) begin
      counters_q <= '0;
    end else if (status_new_q) begin
      counters_q.unlocked <= count_up(counters_q.unlocked, status_q == STATUS_UNLOCKED);
      counters_q.align    <= count_up(counters_q.align, status_q == STATUS_ALIGN);
      counters_q.bcn      <= count_up(counters_q.bcn, status_q == STATUS_BCN);
      counters_q.marker   <= count_up(counters_q.marker, status_q == STATUS_MARKER);
      counters_q.crc      <= count_up(counters_q.crc, status_q == STATUS_CRC);
    end
  end

  assign status_o   = status_q;
  assign state_o    = state_q;
  assign counters_o = counters_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT(write_slot_empty_a, !meta_q[wslot_q].full, clk_i, rst_ni)
  `DBK_ASSERT(pos_in_frame_a, pos_q <= POS_W'(LAST_WORD), clk_i, rst_ni)
  `DBK_ASSERT(state_legal_a, state_q inside {LANE_HUNT, LANE_VERIFY, LANE_LOCKED}, clk_i, rst_ni)
  `DBK_ASSERT(collect_only_in_hunt_a, collect_q |-> (state_q == LANE_HUNT), clk_i, rst_ni)

  logic any_full;

  always_comb begin
    any_full = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      any_full |= meta_q[s].full;
    end
  end

  `DBK_ASSERT(slots_empty_unlocked_a, (state_q != LANE_LOCKED) |-> !any_full, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(status_known_a, status_q, clk_i, rst_ni)
  `DBK_ASSERT(prelock_range_a, prelock_q <= PRELOCK_W'(PRELOCK_READS), clk_i, rst_ni)
  `DBK_ASSERT(prelock_full_unlocked_a, !locked |-> (prelock_q == PRELOCK_W'(PRELOCK_READS)), clk_i,
              rst_ni)
  `DBK_COVER(prelock_second_read_c, prelock_read && (prelock_q == PRELOCK_W'(1)), clk_i, rst_ni)

  logic side_read;

  assign side_read = read_en_i && rd_hit_q && rd_side_q && (read_word_i < WORD_IDX_W'(SIDE_WORDS));

  `DBK_ASSERT(candidate_stable_a, side_read |-> !cand_load, clk_i, rst_ni)
  `DBK_COVER(candidate_in_side_read_c, side_read && marker_match, clk_i, rst_ni)

  `DBK_COVER(alignment_error_c, decide_i && (status == STATUS_ALIGN), clk_i, rst_ni)
  `DBK_COVER(older_duplicate_c, deliver && (hit[1] || hit[2]) && hit[0], clk_i, rst_ni)

endmodule

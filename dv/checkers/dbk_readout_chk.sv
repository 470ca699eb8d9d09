// ============================================================================
// dbk_readout_chk.sv : readout order, slot and latency buffer checks
// ============================================================================

module dbk_readout_chk
  import dbk_pkg::*;
  import dbk_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               rec_valid_i,
    input logic [  SEQ_W-1:0] rec_seq_i,
    input logic               acc_valid_i,
    input logic [  SEQ_W-1:0] acc_seq_i,
    input logic [EVENT_W-1:0] acc_event_i,

    input logic [ EVENT_W-1:0] ro_event_i,
    input logic [  LOST_W-1:0] ro_lost_i,
    input logic [WINDOW_W-1:0] ro_pre_i,
    input logic [WINDOW_W-1:0] ro_post_i,
    input logic                ro_tvalid_i,
    input logic                ro_tlast_i,
    input logic                ro_tready_i,
    input logic                busy_i,

    input logic [       SEQ_W-1:0] l1_latency_i,
    input logic [    WINDOW_W-1:0] pre_i,
    input logic [    WINDOW_W-1:0] post_i,
    input logic                    take_i,
    input logic [DERAND_CNT_W-1:0] free_i,

    input logic                 lb_en_i,
    input logic                 lb_we_i,
    input logic [LB_ADDR_W-1:0] lb_addr_i,
    input logic [    SEQ_W-1:0] lb_seq_i,

    input logic                     job_active_i,
    input logic                     copy_valid_i,
    input logic                     copy_header_i,
    input logic                     copy_last_i,
    input logic [DERAND_ADDR_W-1:0] copy_addr_i,
    input logic                     ser_grant_i,
    input logic [DERAND_ADDR_W-1:0] ser_addr_i
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Accept order and slot count
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int BUSY_LEVEL = DERAND_SLOTS - BUSY_FREE_SLOTS;
  localparam int IDLE_LIMIT = 12;
  localparam int IDLE_W     = 5;
  // verilog_format: on

  typedef struct packed {
    logic [EVENT_W-1:0] event_num;
    logic [LOST_W-1:0]  lost;
  } entry_t;

  entry_t                    order_q     [DERAND_SLOTS];
  logic   [DERAND_IDX_W-1:0] wr_q;
  logic   [DERAND_IDX_W-1:0] rd_q;
  logic   [DERAND_CNT_W-1:0] held_q;
  logic   [DERAND_CNT_W-1:0] waiting_q;
  logic   [      LOST_W-1:0] lost_q;
  logic                      in_event_q;
  logic                      done;
  logic                      first;
  logic                      free;
  logic                      spaced;
  logic                      expect_take;
  logic   [      IDLE_W-1:0] idle_q;
  logic   [     PHASE_W-1:0] since_q;

  assign done        = ro_tvalid_i && ro_tready_i && ro_tlast_i;
  assign first       = ro_tvalid_i && !in_event_q;
  assign free        = (held_q != DERAND_CNT_W'(DERAND_SLOTS)) || done;
  assign spaced      = (since_q == PHASE_W'(CROSSING_CYCLES));
  assign expect_take = acc_valid_i && free && spaced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q       <= '0;
      rd_q       <= '0;
      held_q     <= '0;
      waiting_q  <= '0;
      lost_q     <= '0;
      in_event_q <= 1'b0;
      idle_q     <= '0;
      since_q    <= PHASE_W'(CROSSING_CYCLES);
    end else begin
      if (expect_take) begin
        since_q <= PHASE_W'(1);
      end else if (since_q != PHASE_W'(CROSSING_CYCLES)) begin
        since_q <= since_q + 1'b1;
      end
      idle_q    <= ((held_q != '0) && !ro_tvalid_i) ? idle_q + 1'b1 : '0;
      held_q    <= held_q + DERAND_CNT_W'(expect_take) - DERAND_CNT_W'(done);
      waiting_q <= waiting_q + DERAND_CNT_W'(expect_take) - DERAND_CNT_W'(first && ro_tready_i);
      if (ro_tvalid_i && ro_tready_i) begin
        in_event_q <= !ro_tlast_i;
      end
      if (expect_take) begin
        order_q[wr_q] <= '{event_num: acc_event_i, lost: lost_q};
        wr_q          <= wr_q + 1'b1;
        lost_q        <= '0;
      end else if (acc_valid_i && (lost_q != '1)) begin
        lost_q <= lost_q + 1'b1;
      end
      if (first && ro_tready_i) begin
        rd_q <= rd_q + 1'b1;
      end
    end
  end

  // Events leave once each, in accept order, with their own header
  `DBK_ASSERT(event_has_accept_a, first |-> (waiting_q != '0), clk_i, rst_ni)
  `DBK_ASSERT(
      event_in_accept_order_a,
      first |-> (ro_event_i == order_q[rd_q].event_num) && (ro_lost_i == order_q[rd_q].lost),
      clk_i, rst_ni)
  `DBK_ASSERT(event_done_was_held_a, done |-> (held_q != '0), clk_i, rst_ni)

  // Held events keep the port busy
  `DBK_ASSERT(held_event_progress_a, idle_q < IDLE_W'(IDLE_LIMIT), clk_i, rst_ni)

  // --------------------------------------------------------------------------
  // Event length and words without gaps
  // --------------------------------------------------------------------------
  // Words 0 to 19 of every crossing of the window and the tau words of
  // crossing t follow the two header words
  localparam int EVENT_MAX_W = $clog2(EVENT_HEADER_WORDS + RECORD_WORDS * MAX_WINDOW + 1);

  logic [EVENT_MAX_W-1:0] word_index_q;
  logic [EVENT_MAX_W-1:0] length_q;
  logic [EVENT_MAX_W-1:0] length;

  assign length = first ? EVENT_MAX_W'(EVENT_HEADER_WORDS + REC_TAU_WORDS)
      + EVENT_MAX_W'(REC_BASE_WORDS) * (EVENT_MAX_W'(ro_pre_i) + EVENT_MAX_W'(ro_post_i) + 1'b1)
      : length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_index_q <= '0;
      length_q     <= '0;
    end else if (ro_tvalid_i && ro_tready_i) begin
      word_index_q <= ro_tlast_i ? '0 : word_index_q + 1'b1;
      length_q     <= length;
    end
  end

  `DBK_ASSERT(event_length_a,
              ro_tvalid_i && ro_tready_i |-> ro_tlast_i == (word_index_q + 1'b1 == length), clk_i,
              rst_ni)

  // Once its first word is taken, every word of an event is offered in the
  // next cycle
  `DBK_ASSERT(event_no_gap_a, in_event_q |-> ro_tvalid_i, clk_i, rst_ni)

  // An accept is taken whenever a slot is free and the last accept taken is
  // at least a crossing back, and busy tracks the count
  `DBK_ASSERT(accept_taken_when_free_a, acc_valid_i |-> (take_i == expect_take), clk_i, rst_ni)
  `DBK_ASSERT(busy_below_four_free_a, busy_i == (held_q > DERAND_CNT_W'(BUSY_LEVEL)), clk_i, rst_ni)
  `DBK_ASSERT(free_slots_match_a, free_i == DERAND_CNT_W'(DERAND_SLOTS) - held_q, clk_i, rst_ni)

  // --------------------------------------------------------------------------
  // Latency buffer rows and derandomizer slots
  // --------------------------------------------------------------------------
  // Crossings are numbered here without wrap, from the sequence numbers of the
  // records, so that a row last written 512 crossings before the one asked for
  // is seen. An accept is placed within 256 crossings of the last record. Only
  // rows whose latest record is the crossing asked for are checked, because
  // the buffer itself is not reset and a cut crossing writes no row.
  localparam int CROSSING_W = 40;

  logic [   CROSSING_W-1:0] last_crossing_q;
  logic                     any_record_q;
  logic [   CROSSING_W-1:0] rec_crossing;
  logic [   CROSSING_W-1:0] acc_crossing;
  logic [   CROSSING_W-1:0] row_given_q      [LATENCY_ROWS];
  logic [   CROSSING_W-1:0] row_stored_q     [LATENCY_ROWS];
  logic [   CROSSING_W-1:0] read_stored_q;
  logic [   CROSSING_W-1:0] event_crossing_q;
  logic [   CROSSING_W-1:0] copy_crossing_q;
  logic [   CROSSING_W-1:0] copy_given;
  logic [    REC_IDX_W-1:0] copy_rows_q;
  logic [      PHASE_W-1:0] copy_writes_q;
  logic [    REC_IDX_W-1:0] copy_row_q;
  logic                     copy_last;
  logic [ DERAND_IDX_W-1:0] fill_slot_q;
  logic [ DERAND_IDX_W-1:0] read_slot_q;
  logic [ DERAND_CNT_W-1:0] filled_q;
  logic [ DERAND_CNT_W-1:0] unread_q;
  logic [    REC_IDX_W-1:0] slot_rows_q      [DERAND_SLOTS];
  logic [    REC_IDX_W-1:0] read_row_q;
  logic                     read_slot_end;
  logic [DERAND_ADDR_W-1:0] fill_row;
  logic [DERAND_ADDR_W-1:0] read_row;

  assign rec_crossing = any_record_q
      ? last_crossing_q + CROSSING_W'(SEQ_W'(rec_seq_i - last_crossing_q[SEQ_W-1:0]))
      : CROSSING_W'(rec_seq_i);
  assign acc_crossing = last_crossing_q
      + CROSSING_W'(signed'(SEQ_W'(acc_seq_i - last_crossing_q[SEQ_W-1:0])));
  assign copy_given = row_given_q[LB_ADDR_W'(copy_crossing_q)];
  assign copy_last = (copy_row_q + 1'b1 == copy_rows_q);
  assign fill_row = DERAND_ADDR_W'(fill_slot_q) * DERAND_ADDR_W'(MAX_WINDOW)
      + DERAND_ADDR_W'(copy_row_q);
  assign read_row = DERAND_ADDR_W'(read_slot_q) * DERAND_ADDR_W'(MAX_WINDOW)
      + DERAND_ADDR_W'(read_row_q);
  assign read_slot_end = (read_row_q + 1'b1 == slot_rows_q[read_slot_q]);

  // The stored crossing follows the RAM port behind the falling-edge stage of
  // the buffer, so that a write lost or misplaced on its way into the buffer
  // leaves the row stale. The stage passes each request within its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_crossing_q <= '0;
      any_record_q    <= 1'b0;
      read_stored_q   <= '1;
      for (int row = 0; row < LATENCY_ROWS; row++) begin
        row_given_q[row]  <= '1;
        row_stored_q[row] <= '1;
      end
    end else begin
      if (rec_valid_i) begin
        last_crossing_q                    <= rec_crossing;
        any_record_q                       <= 1'b1;
        row_given_q[LB_ADDR_W'(rec_seq_i)] <= rec_crossing;
      end
      if (lb_en_i && lb_we_i) begin
        row_stored_q[lb_addr_i] <= rec_crossing;
      end
      if (lb_en_i && !lb_we_i) begin
        read_stored_q <= row_stored_q[lb_addr_i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_crossing_q <= '0;
      copy_crossing_q  <= '0;
      copy_rows_q      <= '0;
      copy_writes_q    <= '0;
      copy_row_q       <= '0;
      fill_slot_q      <= '0;
      read_slot_q      <= '0;
      filled_q         <= '0;
      unread_q         <= '0;
      read_row_q       <= '0;
      for (int s = 0; s < DERAND_SLOTS; s++) begin
        slot_rows_q[s] <= '0;
      end
    end else begin
      if (copy_valid_i) begin
        copy_crossing_q <= copy_crossing_q + 1'b1;
        copy_row_q      <= copy_last ? '0 : copy_row_q + 1'b1;
      end
      if (take_i) begin
        event_crossing_q <= acc_crossing - CROSSING_W'(l1_latency_i);
        copy_crossing_q  <= acc_crossing - CROSSING_W'(l1_latency_i) - CROSSING_W'(pre_i);
        copy_rows_q      <= REC_IDX_W'(pre_i) + REC_IDX_W'(post_i) + 1'b1;
      end
      if (take_i) begin
        copy_writes_q <= '0;
      end else if (rec_valid_i && (copy_writes_q != '1)) begin
        copy_writes_q <= copy_writes_q + 1'b1;
      end

      if (copy_valid_i && copy_last) begin
        slot_rows_q[fill_slot_q] <= copy_rows_q;
        fill_slot_q              <= fill_slot_q + 1'b1;
      end
      if (ser_grant_i && read_slot_end) begin
        read_slot_q <= read_slot_q + 1'b1;
        read_row_q  <= '0;
      end else if (ser_grant_i) begin
        read_row_q <= read_row_q + 1'b1;
      end
      filled_q <= filled_q + DERAND_CNT_W'(copy_valid_i && copy_last) - DERAND_CNT_W'(done);
      unread_q <= unread_q + DERAND_CNT_W'(copy_valid_i && copy_last)
          - DERAND_CNT_W'(ser_grant_i && read_slot_end);
    end
  end

  // Each record copied is the crossing its accept asks for, and the header
  // record is the accepted crossing itself
  `DBK_ASSERT(
      copy_reads_window_a,
      copy_valid_i && (copy_given == copy_crossing_q) |-> (read_stored_q == copy_crossing_q) && (lb_seq_i == SEQ_W'(copy_crossing_q)),
      clk_i, rst_ni)
  `DBK_ASSERT(copy_header_is_accepted_a,
              copy_valid_i |-> copy_header_i == (copy_crossing_q == event_crossing_q), clk_i,
              rst_ni)

  // A copy takes one cycle per row, one more for each record write since its
  // accept and one for the last derandomizer write. With writes nine cycles
  // apart that is at most five cycles, as the readout proof shows.
  `DBK_ASSERT(copy_time_bounded_a,
              job_active_i |-> int'(since_q) <= int'(copy_rows_q) + int'(copy_writes_q) + 1, clk_i,
              rst_ni)

  // Copies fill a free slot in turn. The serializer reads the rows of each
  // filled slot once, in order, and a slot only after the one before it.
  `DBK_ASSERT(
      derand_write_free_slot_a,
      copy_valid_i |-> (filled_q != DERAND_CNT_W'(DERAND_SLOTS)) && (copy_addr_i == fill_row) && (copy_last_i == copy_last),
      clk_i, rst_ni)
  `DBK_ASSERT(derand_read_held_slot_a,
              ser_grant_i |-> (unread_q != '0) && (ser_addr_i == read_row), clk_i, rst_ni)

  // An event copied a cycle before the last word of the one ahead follows
  // it with no idle cycle
  `DBK_ASSERT(event_back_to_back_a, done && $past(filled_q > DERAND_CNT_W'(1)) |=> ro_tvalid_i,
              clk_i, rst_ni)

endmodule

bind dbk_readout dbk_readout_chk u_readout_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rec_valid_i  (rec_valid_i),
    .rec_seq_i    (rec_seq_i),
    .acc_valid_i  (acc_valid_i),
    .acc_seq_i    (acc_seq_i),
    .acc_event_i  (acc_event_i),
    .ro_event_i   (ro_tdata_o[dbk_readout_pkg::HDR0_EVENT_LSB+:EVENT_W]),
    .ro_lost_i    (ro_tdata_o[dbk_readout_pkg::HDR0_LOST_LSB+:dbk_readout_pkg::LOST_W]),
    .ro_pre_i     (ro_tdata_o[dbk_readout_pkg::HDR0_PRE_LSB+:WINDOW_W]),
    .ro_post_i    (ro_tdata_o[dbk_readout_pkg::HDR0_POST_LSB+:WINDOW_W]),
    .ro_tvalid_i  (ro_tvalid_o),
    .ro_tlast_i   (ro_tlast_o),
    .ro_tready_i  (ro_tready_i),
    .busy_i       (busy_o),
    .l1_latency_i (l1_latency),
    .pre_i        (pre),
    .post_i       (post),
    .take_i       (u_copy.take),
    .free_i       (u_copy.free_q),
    .lb_en_i      (u_latency_buffer.u_ram.en_i),
    .lb_we_i      (u_latency_buffer.u_ram.we_i),
    .lb_addr_i    (u_latency_buffer.u_ram.addr_i),
    .lb_seq_i     (lb_rdata[dbk_pkg::REC_SEQ_LSB+:SEQ_W]),
    .job_active_i (u_copy.job_active_q),
    .copy_valid_i (u_copy.copy_valid_q),
    .copy_header_i(u_copy.copy_header_q),
    .copy_last_i  (u_copy.copy_last_q),
    .copy_addr_i  (u_copy.copy_addr_q),
    .ser_grant_i  (ser_grant),
    .ser_addr_i   (ser_addr)
);

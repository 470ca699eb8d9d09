// ============================================================================
// dbk_readout_ser.sv : event descriptor queue and AXI4-Stream serializer
// ============================================================================

module dbk_readout_ser
  import dbk_pkg::*;
  import dbk_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        push_i,
    input logic     [DERAND_IDX_W-1:0] push_slot_i,
    input ro_desc_t                    push_desc_i,

    output logic                        rd_req_o,
    output logic    [DERAND_ADDR_W-1:0] rd_addr_o,
    input  logic                        rd_grant_i,
    input  record_t                     rd_data_i,

    output logic [WORD_W-1:0] ro_tdata_o,
    output logic              ro_tvalid_o,
    output logic              ro_tlast_o,
    input  logic              ro_tready_i,

    output logic                    event_done_o,
    output logic [DERAND_CNT_W-1:0] queued_o
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam int HEADER_LAST   = EVENT_HEADER_WORDS - 1;
  localparam int BASE_LAST     = REC_BASE_WORDS - 1;
  localparam int RECORD_LAST   = RECORD_WORDS - 1;
  localparam int IN_FLIGHT_MAX = 2;
  localparam int IN_FLIGHT_W   = 2;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Descriptor queue, one entry per derandomizer slot
  // --------------------------------------------------------------------------
  ro_desc_t                    head;
  logic                        fetch;
  logic                        empty;
  logic                        full;
  logic     [DERAND_CNT_W-1:0] count;
  logic     [DERAND_IDX_W-1:0] head_slot_q;

  dbk_fifo #(
      .DEPTH(DERAND_SLOTS),
      .WIDTH($bits(ro_desc_t))
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (push_desc_i),
      .pop_i  (fetch),
      .data_o (head),
      .empty_o(empty),
      .full_o (full),
      .count_o(count)
  );

  // Slots are taken in turn, so the head event sits in the slot after the
  // one fetched last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_slot_q <= '0;
    end else if (fetch) begin
      head_slot_q <= head_slot_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Loader: header register and record reads into the prefetch buffer
  // --------------------------------------------------------------------------
  // The loader works one segment ahead of the output register, so every
  // record is read while the segment before it is still being sent.
  logic                           header_valid_q;
  ro_desc_t                       header_q;
  logic                           load_active_q;
  logic       [    REC_IDX_W-1:0] load_left_q;
  logic       [    REC_IDX_W-1:0] load_index_q;
  logic       [     WINDOW_W-1:0] load_pre_q;
  logic       [DERAND_ADDR_W-1:0] load_addr_q;
  logic                           read_issue;
  logic                           rd_wait_q;
  logic                           rd_tau_q;
  logic                           rd_final_q;
  logic                           next_valid_q;
  lane_word_t [    RECORD_LAST:0] next_q;
  logic       [   REC_WORD_W-1:0] next_last_q;
  logic                           next_final_q;
  logic       [  IN_FLIGHT_W-1:0] in_flight_q;

  logic                           handshake;
  logic                           segment_end;
  logic                           event_done;
  logic                           advance;
  logic                           between;
  logic                           load_header;
  logic                           load_record;

  assign fetch      = !empty && !header_valid_q && !load_active_q;
  assign rd_req_o   = load_active_q && !next_valid_q && !rd_wait_q;
  assign rd_addr_o  = load_addr_q;
  assign read_issue = rd_req_o && rd_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid_q <= 1'b0;
      load_active_q  <= 1'b0;
      load_left_q    <= '0;
      load_index_q   <= '0;
      rd_wait_q      <= 1'b0;
      next_valid_q   <= 1'b0;
      in_flight_q    <= '0;
    end else begin
      rd_wait_q   <= read_issue;
      in_flight_q <= in_flight_q + IN_FLIGHT_W'(fetch) - IN_FLIGHT_W'(event_done);

      if (fetch) begin
        header_valid_q <= 1'b1;
      end else if (load_header) begin
        header_valid_q <= 1'b0;
      end

      if (fetch) begin
        load_active_q <= 1'b1;
        load_left_q   <= REC_IDX_W'(head.pre) + REC_IDX_W'(head.post) + 1'b1;
        load_index_q  <= '0;
      end else if (read_issue) begin
        load_active_q <= (load_left_q != REC_IDX_W'(1));
        load_left_q   <= load_left_q - 1'b1;
        load_index_q  <= load_index_q + 1'b1;
      end

      if (rd_wait_q) begin
        next_valid_q <= 1'b1;
      end else if (load_record) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      header_q    <= head;
      load_pre_q  <= head.pre;
      load_addr_q <= slot_first_row(head_slot_q);
    end else if (read_issue) begin
      load_addr_q <= load_addr_q + 1'b1;
    end
    if (read_issue) begin
      rd_tau_q   <= (load_index_q == REC_IDX_W'(load_pre_q));
      rd_final_q <= (load_left_q == REC_IDX_W'(1));
    end
    if (rd_wait_q) begin
      next_q       <= rd_data_i;
      next_last_q  <= REC_WORD_W'(rd_tau_q ? RECORD_LAST : BASE_LAST);
      next_final_q <= rd_final_q;
    end
  end

  assign queued_o = count + DERAND_CNT_W'(in_flight_q);

  // --------------------------------------------------------------------------
  // Output register and segment buffer
  // --------------------------------------------------------------------------
  logic       [    WORD_W-1:0] tdata_q;
  logic                        tvalid_q;
  logic                        tlast_q;
  logic                        open_q;
  lane_word_t [ RECORD_LAST:1] segment_q;
  logic       [REC_WORD_W-1:0] word_q;
  logic       [REC_WORD_W-1:0] word_last_q;
  logic                        final_q;
  logic                        header_seg_q;
  logic                        tau_sent_q;

  assign handshake   = tvalid_q && ro_tready_i;
  assign segment_end = handshake && (word_q == word_last_q);
  assign event_done  = handshake && tlast_q;
  assign advance     = !tvalid_q || segment_end;
  assign between     = !open_q || event_done;
  assign load_header = advance && between && header_valid_q;
  assign load_record = advance && !between && next_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q     <= 1'b0;
      tlast_q      <= 1'b0;
      open_q       <= 1'b0;
      word_q       <= '0;
      word_last_q  <= '0;
      final_q      <= 1'b0;
      header_seg_q <= 1'b0;
      tau_sent_q   <= 1'b0;
    end else begin
      if (load_header) begin
        open_q <= 1'b1;
      end else if (event_done) begin
        open_q <= 1'b0;
      end

      if (load_header) begin
        tvalid_q     <= 1'b1;
        tlast_q      <= 1'b0;
        word_q       <= '0;
        word_last_q  <= REC_WORD_W'(HEADER_LAST);
        final_q      <= 1'b0;
        header_seg_q <= 1'b1;
        tau_sent_q   <= 1'b0;
      end else if (load_record) begin
        tvalid_q     <= 1'b1;
        tlast_q      <= 1'b0;
        word_q       <= '0;
        word_last_q  <= next_last_q;
        final_q      <= next_final_q;
        header_seg_q <= 1'b0;
        tau_sent_q   <= tau_sent_q || (next_last_q == REC_WORD_W'(RECORD_LAST));
      end else if (segment_end) begin
        tvalid_q <= 1'b0;
        tlast_q  <= 1'b0;
      end else if (handshake) begin
        word_q  <= word_q + 1'b1;
        tlast_q <= final_q && (word_q + 1'b1 == word_last_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_header) begin
      tdata_q                               <= '0;
      tdata_q[HDR0_EVENT_LSB+:EVENT_W]      <= header_q.event_num;
      tdata_q[HDR0_BCN_LSB+:BCN_W]          <= header_q.bcn;
      tdata_q[HDR0_PRE_LSB+:WINDOW_W]       <= header_q.pre;
      tdata_q[HDR0_POST_LSB+:WINDOW_W]      <= header_q.post;
      tdata_q[HDR0_LOST_LSB+:LOST_W]        <= header_q.lost;
      segment_q[1]                          <= '0;
      segment_q[1][HDR1_ORBIT_LSB+:ORBIT_W] <= header_q.orbit;
      segment_q[1][HDR1_SEQ_LSB+:SEQ_W]     <= header_q.seq;
    end else if (load_record) begin
      tdata_q   <= next_q[0];
      segment_q <= next_q[RECORD_LAST:1];
    end else if (handshake && !segment_end) begin
      tdata_q <= segment_q[word_q+1'b1];
    end
  end

  assign ro_tdata_o   = tdata_q;
  assign ro_tvalid_o  = tvalid_q;
  assign ro_tlast_o   = tlast_q;
  assign event_done_o = event_done;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // AXI4-Stream source rules
  `DBK_ASSERT(tvalid_hold_a, tvalid_q && !ro_tready_i |=> tvalid_q, clk_i, rst_ni)
  `DBK_ASSERT(tdata_hold_a, tvalid_q && !ro_tready_i |=> $stable(tdata_q) && $stable(tlast_q),
              clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(tvalid_known_a, tvalid_q, clk_i, rst_ni)
  `DBK_ASSERT(tdata_known_a, tvalid_q |-> !$isunknown({tdata_q, tlast_q}), clk_i, rst_ni)

  // Queue bounds
  `DBK_ASSERT(queue_no_overflow_a, push_i |-> !full, clk_i, rst_ni)
  `DBK_ASSERT(queue_no_underflow_a, fetch |-> !empty, clk_i, rst_ni)
  `DBK_ASSERT(queue_in_slot_order_a, push_i |-> push_slot_i == head_slot_q + DERAND_IDX_W'(count),
              clk_i, rst_ni)
  `DBK_ASSERT(in_flight_bound_a, in_flight_q <= IN_FLIGHT_W'(IN_FLIGHT_MAX), clk_i, rst_ni)

  // Prefetch buffer and header register
  `DBK_ASSERT(load_into_empty_a, rd_wait_q |-> !next_valid_q, clk_i, rst_ni)
  `DBK_ASSERT(header_after_last_a, load_header |-> !tvalid_q || event_done, clk_i, rst_ni)
  `DBK_ASSERT(last_ends_event_a, event_done |-> open_q && final_q && !header_seg_q && tau_sent_q,
              clk_i, rst_ni)
  `DBK_ASSERT(
      record_length_a,
      load_record |-> (next_last_q == REC_WORD_W'(BASE_LAST)) || (!tau_sent_q && (next_last_q == REC_WORD_W'(RECORD_LAST))),
      clk_i, rst_ni)

  // No idle cycle inside an event, whatever the sink does. The next record
  // is already buffered when the last word of a segment is taken.
  `DBK_ASSERT(event_no_gap_a, open_q |-> tvalid_q, clk_i, rst_ni)
  `DBK_ASSERT(record_ready_at_end_a, segment_end && !final_q |-> next_valid_q, clk_i, rst_ni)

  // An event queued a cycle before the last word of the one ahead has its
  // header ready for the next cycle
  `DBK_ASSERT(event_back_to_back_a, event_done && $past(!empty || header_valid_q)
                                    |-> header_valid_q, clk_i, rst_ni)

  `DBK_COVER(back_to_back_c, event_done && load_header, clk_i, rst_ni)
  `DBK_COVER(read_waits_for_copy_c, rd_req_o && !rd_grant_i, clk_i, rst_ni)

endmodule

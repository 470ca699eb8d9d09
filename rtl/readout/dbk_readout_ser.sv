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

  localparam int HEADER_LAST = EVENT_HEADER_WORDS - 1;
  localparam int RECORD_LAST = RECORD_WORDS - 1;

  // --------------------------------------------------------------------------
  // Descriptor queue, one entry per derandomizer slot
  // --------------------------------------------------------------------------
  ro_desc_t                    head;
  logic                        pop;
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
      .pop_i  (pop),
      .data_o (head),
      .empty_o(empty),
      .full_o (full),
      .count_o(count)
  );

  // Slots are taken in turn, so the head event sits in the slot after the
  // one popped last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_slot_q <= '0;
    end else if (pop) begin
      head_slot_q <= head_slot_q + 1'b1;
    end
  end

  assign queued_o = count;

  // --------------------------------------------------------------------------
  // Event sequencing
  // --------------------------------------------------------------------------
  logic                           active_q;
  logic       [    REC_IDX_W-1:0] rec_left_q;
  logic       [    REC_IDX_W-1:0] rec_index_q;
  logic                           rd_wait_q;
  logic                           start;
  logic                           handshake;
  logic                           segment_end;
  logic                           read_issue;
  logic       [DERAND_ADDR_W-1:0] slot_base;

  logic       [       WORD_W-1:0] tdata_q;
  logic                           tvalid_q;
  logic                           tlast_q;
  lane_word_t [    RECORD_LAST:1] segment_q;
  logic       [   REC_WORD_W-1:0] word_q;
  logic       [   REC_WORD_W-1:0] word_last_q;
  logic                           final_q;

  assign handshake   = tvalid_q && ro_tready_i;
  assign segment_end = handshake && (word_q == word_last_q);
  assign pop         = handshake && tlast_q;
  assign start       = !active_q && !empty;

  // The next record is fetched while the last word of the segment is taken
  assign rd_req_o    = active_q && (rec_left_q != '0) && !rd_wait_q && (!tvalid_q || segment_end);
  assign read_issue  = rd_req_o && rd_grant_i;

  assign slot_base   = slot_first_row(head_slot_q);
  assign rd_addr_o   = slot_base + DERAND_ADDR_W'(rec_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      rec_left_q  <= '0;
      rec_index_q <= '0;
      rd_wait_q   <= 1'b0;
    end else begin
      rd_wait_q <= read_issue;
      if (start) begin
        active_q    <= 1'b1;
        rec_left_q  <= REC_IDX_W'(head.pre) + REC_IDX_W'(head.post) + 1'b1;
        rec_index_q <= '0;
      end else begin
        if (pop) begin
          active_q <= 1'b0;
        end
        if (read_issue) begin
          rec_left_q  <= rec_left_q - 1'b1;
          rec_index_q <= rec_index_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output register and segment buffer
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q    <= 1'b0;
      tlast_q     <= 1'b0;
      word_q      <= '0;
      word_last_q <= '0;
      final_q     <= 1'b0;
    end else if (start) begin
      tvalid_q    <= 1'b1;
      tlast_q     <= 1'b0;
      word_q      <= '0;
      word_last_q <= REC_WORD_W'(HEADER_LAST);
      final_q     <= 1'b0;
    end else if (rd_wait_q) begin
      tvalid_q    <= 1'b1;
      tlast_q     <= 1'b0;
      word_q      <= '0;
      word_last_q <= REC_WORD_W'(RECORD_LAST);
      final_q     <= (rec_left_q == '0);
    end else if (handshake) begin
      if (segment_end) begin
        tvalid_q <= 1'b0;
        tlast_q  <= 1'b0;
      end else begin
        word_q  <= word_q + 1'b1;
        tlast_q <= final_q && (word_q + 1'b1 == word_last_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tdata_q                               <= '0;
      tdata_q[HDR0_EVENT_LSB+:EVENT_W]      <= head.event_num;
      tdata_q[HDR0_BCN_LSB+:BCN_W]          <= head.bcn;
      tdata_q[HDR0_PRE_LSB+:WINDOW_W]       <= head.pre;
      tdata_q[HDR0_POST_LSB+:WINDOW_W]      <= head.post;
      tdata_q[HDR0_LOST_LSB+:LOST_W]        <= head.lost;
      segment_q[1]                          <= '0;
      segment_q[1][HDR1_ORBIT_LSB+:ORBIT_W] <= head.orbit;
      segment_q[1][HDR1_SEQ_LSB+:SEQ_W]     <= head.seq;
    end else if (rd_wait_q) begin
      tdata_q   <= rd_data_i[WORD_W-1:0];
      segment_q <= rd_data_i[RECORD_W-1:WORD_W];
    end else if (handshake && !segment_end) begin
      tdata_q <= segment_q[word_q+1'b1];
    end
  end

  assign ro_tdata_o   = tdata_q;
  assign ro_tvalid_o  = tvalid_q;
  assign ro_tlast_o   = tlast_q;
  assign event_done_o = pop;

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
  `DBK_ASSERT(queue_no_underflow_a, pop |-> !empty, clk_i, rst_ni)
  `DBK_ASSERT(queue_in_slot_order_a, push_i |-> push_slot_i == head_slot_q + DERAND_IDX_W'(count),
              clk_i, rst_ni)

  // Sequencing
  `DBK_ASSERT(load_when_idle_a, rd_wait_q |-> !tvalid_q && active_q, clk_i, rst_ni)
  `DBK_ASSERT(start_when_idle_a, start |-> !tvalid_q && !rd_wait_q, clk_i, rst_ni)
  `DBK_ASSERT(last_ends_event_a, pop |-> active_q && (rec_left_q == '0) && final_q, clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_readout.sv : latency buffer, derandomizer and accept readout
// ============================================================================

module dbk_readout
  import dbk_pkg::*;
  import dbk_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                rec_valid_i,
    input record_t             rec_i,
    input logic    [SEQ_W-1:0] rec_seq_i,

    input logic               acc_valid_i,
    input logic [  SEQ_W-1:0] acc_seq_i,
    input logic [EVENT_W-1:0] acc_event_i,

    input  logic     cfg_commit_i,
    input  logic     cnt_clear_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic [WORD_W-1:0] ro_tdata_o,
    output logic              ro_tvalid_o,
    output logic              ro_tlast_o,
    input  logic              ro_tready_i,
    output logic              busy_o
);

  `include "dbk_assert.svh"

  localparam int LB_ADDR_W = $clog2(LATENCY_ROWS);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [       SEQ_W-1:0] l1_latency;
  logic [    WINDOW_W-1:0] pre;
  logic [    WINDOW_W-1:0] post;
  logic                    drop;
  logic                    event_done;
  logic [DERAND_CNT_W-1:0] free_q;
  logic                    busy_q;

  dbk_readout_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .cfg_commit_i(cfg_commit_i),
      .cnt_clear_i (cnt_clear_i),
      .drop_i      (drop),
      .event_done_i(event_done),
      .free_slots_i(free_q),
      .busy_i      (busy_q),
      .l1_latency_o(l1_latency),
      .pre_o       (pre),
      .post_o      (post)
  );

  // --------------------------------------------------------------------------
  // Slot allocation
  // --------------------------------------------------------------------------
  logic                    slot_free;
  logic                    spaced;
  logic                    take;
  logic [DERAND_CNT_W-1:0] free_d;
  logic [DERAND_IDX_W-1:0] alloc_q;
  logic [      LOST_W-1:0] lost_q;
  logic [     PHASE_W-1:0] spacing_q;

  // A slot freed by the last word in the accept cycle is already available.
  // Only a phase move brings two accepts closer than a crossing, and the later
  // one is then dropped, so a running copy job is never restarted.
  assign slot_free = (free_q != '0) || event_done;
  assign spaced    = (spacing_q == '0);
  assign take      = acc_valid_i && slot_free && spaced;
  assign drop      = acc_valid_i && !take;
  assign free_d    = free_q - DERAND_CNT_W'(take) + DERAND_CNT_W'(event_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= DERAND_CNT_W'(DERAND_SLOTS);
      busy_q    <= 1'b0;
      alloc_q   <= '0;
      lost_q    <= '0;
      spacing_q <= '0;
    end else begin
      free_q <= free_d;
      busy_q <= (free_d < DERAND_CNT_W'(BUSY_FREE_SLOTS));
      if (take) begin
        alloc_q <= alloc_q + 1'b1;
        lost_q  <= '0;
      end else if (drop && (lost_q != '1)) begin
        lost_q <= lost_q + 1'b1;
      end
      if (take) begin
        spacing_q <= PHASE_W'(CROSSING_CYCLES - 1);
      end else if (!spaced) begin
        spacing_q <= spacing_q - 1'b1;
      end
    end
  end

  assign busy_o = busy_q;

  // --------------------------------------------------------------------------
  // Copy job, one per accept
  // --------------------------------------------------------------------------
  logic                        job_active_q;
  logic    [    LB_ADDR_W-1:0] job_row_q;
  logic    [    REC_IDX_W-1:0] job_left_q;
  logic    [    REC_IDX_W-1:0] job_index_q;
  logic    [ DERAND_IDX_W-1:0] job_slot_q;
  logic    [DERAND_ADDR_W-1:0] job_base_q;
  logic    [     WINDOW_W-1:0] job_pre_q;
  logic    [     WINDOW_W-1:0] job_post_q;
  logic    [      EVENT_W-1:0] job_event_q;
  logic    [       LOST_W-1:0] job_lost_q;
  logic    [        BCN_W-1:0] job_bcn_q;
  logic    [      ORBIT_W-1:0] job_orbit_q;
  logic    [        SEQ_W-1:0] job_seq_q;

  logic                        lb_write;
  logic                        lb_read;
  record_t                     lb_rdata;

  logic                        copy_valid_q;
  logic    [DERAND_ADDR_W-1:0] copy_addr_q;
  logic                        copy_header_q;
  logic                        copy_last_q;

  assign lb_write = rec_valid_i;
  assign lb_read  = job_active_q && (job_left_q != '0) && !rec_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q  <= 1'b0;
      job_left_q    <= '0;
      job_index_q   <= '0;
      copy_valid_q  <= 1'b0;
      copy_header_q <= 1'b0;
      copy_last_q   <= 1'b0;
    end else begin
      copy_valid_q <= lb_read;
      if (take) begin
        job_active_q <= 1'b1;
        job_left_q   <= REC_IDX_W'(pre) + REC_IDX_W'(post) + 1'b1;
        job_index_q  <= '0;
      end else begin
        if (copy_valid_q && copy_last_q) begin
          job_active_q <= 1'b0;
        end
        if (lb_read) begin
          job_left_q  <= job_left_q - 1'b1;
          job_index_q <= job_index_q + 1'b1;
        end
      end
      if (lb_read) begin
        copy_header_q <= (job_index_q == REC_IDX_W'(job_pre_q));
        copy_last_q   <= (job_left_q == REC_IDX_W'(1));
      end
    end
  end

  // The first row is q - L1_LATENCY - PRE, modulo the buffer depth
  always_ff @(posedge clk_i) begin
    if (take) begin
      job_row_q   <= acc_seq_i - l1_latency - LB_ADDR_W'(pre);
      job_slot_q  <= alloc_q;
      job_base_q  <= slot_first_row(alloc_q);
      job_pre_q   <= pre;
      job_post_q  <= post;
      job_event_q <= acc_event_i;
      job_lost_q  <= lost_q;
    end else if (lb_read) begin
      job_row_q <= job_row_q + 1'b1;
    end
    if (lb_read) begin
      copy_addr_q <= job_base_q + DERAND_ADDR_W'(job_index_q);
    end
    if (copy_valid_q && copy_header_q) begin
      job_bcn_q   <= lb_rdata[REC_BCN_LSB+:BCN_W];
      job_orbit_q <= lb_rdata[REC_ORBIT_LSB+:ORBIT_W];
      job_seq_q   <= lb_rdata[REC_SEQ_LSB+:SEQ_W];
    end
  end

  // --------------------------------------------------------------------------
  // Latency buffer
  // --------------------------------------------------------------------------
  dbk_ram_sp #(
      .DEPTH(LATENCY_ROWS),
      .WIDTH(RECORD_W)
  ) u_latency_buffer (
      .clk_i  (clk_i),
      .en_i   (lb_write || lb_read),
      .we_i   (lb_write),
      .addr_i (lb_write ? LB_ADDR_W'(rec_seq_i) : job_row_q),
      .wdata_i(rec_i),
      .rdata_o(lb_rdata)
  );

  // --------------------------------------------------------------------------
  // Descriptor of a copied event
  // --------------------------------------------------------------------------
  logic     push;
  ro_desc_t push_desc;

  assign push = copy_valid_q && copy_last_q;

  always_comb begin
    push_desc.event_num = job_event_q;
    push_desc.lost      = job_lost_q;
    push_desc.pre       = job_pre_q;
    push_desc.post      = job_post_q;
    if (copy_header_q) begin
      push_desc.bcn   = lb_rdata[REC_BCN_LSB+:BCN_W];
      push_desc.orbit = lb_rdata[REC_ORBIT_LSB+:ORBIT_W];
      push_desc.seq   = lb_rdata[REC_SEQ_LSB+:SEQ_W];
    end else begin
      push_desc.bcn   = job_bcn_q;
      push_desc.orbit = job_orbit_q;
      push_desc.seq   = job_seq_q;
    end
  end

  // --------------------------------------------------------------------------
  // Derandomizer, copy writes before serializer reads
  // --------------------------------------------------------------------------
  logic                        ser_req;
  logic    [DERAND_ADDR_W-1:0] ser_addr;
  logic                        ser_grant;
  record_t                     derand_rdata;
  logic    [ DERAND_CNT_W-1:0] queued;

  assign ser_grant = ser_req && !copy_valid_q;

  dbk_ram_sp #(
      .DEPTH(DERAND_ROWS),
      .WIDTH(RECORD_W)
  ) u_derandomizer (
      .clk_i  (clk_i),
      .en_i   (copy_valid_q || ser_grant),
      .we_i   (copy_valid_q),
      .addr_i (copy_valid_q ? copy_addr_q : ser_addr),
      .wdata_i(lb_rdata),
      .rdata_o(derand_rdata)
  );

  dbk_readout_ser u_ser (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_slot_i (job_slot_q),
      .push_desc_i (push_desc),
      .rd_req_o    (ser_req),
      .rd_addr_o   (ser_addr),
      .rd_grant_i  (ser_grant),
      .rd_data_i   (derand_rdata),
      .ro_tdata_o  (ro_tdata_o),
      .ro_tvalid_o (ro_tvalid_o),
      .ro_tlast_o  (ro_tlast_o),
      .ro_tready_i (ro_tready_i),
      .event_done_o(event_done),
      .queued_o    (queued)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Each copy finishes before the next accept taken, which comes at least a
  // crossing later, so no read is ever lost
  `DBK_ASSERT(job_done_before_accept_a, take |-> !job_active_q, clk_i, rst_ni)

  // Slot accounting
  `DBK_ASSERT(free_in_range_a, free_q <= DERAND_CNT_W'(DERAND_SLOTS), clk_i, rst_ni)
  `DBK_ASSERT(slots_balance_a, DERAND_SLOTS - int'(free_q) == int'(queued) + int'(job_active_q),
              clk_i, rst_ni)
  `DBK_ASSERT(event_done_has_slot_a, event_done |-> free_q < DERAND_CNT_W'(DERAND_SLOTS), clk_i,
              rst_ni)

  `DBK_COVER(same_cycle_free_c, acc_valid_i && (free_q == '0) && event_done, clk_i, rst_ni)
  `DBK_COVER(drop_c, drop, clk_i, rst_ni)
  `DBK_COVER(close_accept_drop_c, acc_valid_i && slot_free && !spaced, clk_i, rst_ni)
  `DBK_COVER(busy_c, busy_q, clk_i, rst_ni)
  `DBK_COVER(write_delays_read_c, rec_valid_i && job_active_q && (job_left_q != '0), clk_i, rst_ni)

  `DBK_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(acc_known_a, acc_valid_i, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(rec_known_a, rec_valid_i, clk_i, rst_ni)

  // --------------------------------------------------------------------------
  // Derandomizer order and slot count, as proved in dv/formal
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int SVA_BUSY_LEVEL = DERAND_SLOTS - BUSY_FREE_SLOTS;
  localparam int SVA_IDLE_LIMIT = 12;
  localparam int SVA_IDLE_W = 5;

  typedef struct packed {
    logic [EVENT_W-1:0] event_num;
    logic [LOST_W-1:0]  lost;
  } sva_entry_t;

  sva_entry_t                    sva_order_q    [DERAND_SLOTS];
  logic       [DERAND_IDX_W-1:0] sva_wr_q;
  logic       [DERAND_IDX_W-1:0] sva_rd_q;
  logic       [DERAND_CNT_W-1:0] sva_held_q;
  logic       [DERAND_CNT_W-1:0] sva_waiting_q;
  logic       [      LOST_W-1:0] sva_lost_q;
  logic                          sva_in_event_q;
  logic                          sva_done;
  logic                          sva_first;
  logic                          sva_free;
  logic                          sva_spaced;
  logic                          sva_take;
  logic       [  SVA_IDLE_W-1:0] sva_idle_q;
  logic       [     PHASE_W-1:0] sva_since_q;

  assign sva_done   = ro_tvalid_o && ro_tready_i && ro_tlast_o;
  assign sva_first  = ro_tvalid_o && !sva_in_event_q;
  assign sva_free   = (sva_held_q != DERAND_CNT_W'(DERAND_SLOTS)) || sva_done;
  assign sva_spaced = (sva_since_q == PHASE_W'(CROSSING_CYCLES));
  assign sva_take   = acc_valid_i && sva_free && sva_spaced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_wr_q       <= '0;
      sva_rd_q       <= '0;
      sva_held_q     <= '0;
      sva_waiting_q  <= '0;
      sva_lost_q     <= '0;
      sva_in_event_q <= 1'b0;
      sva_idle_q     <= '0;
      sva_since_q    <= PHASE_W'(CROSSING_CYCLES);
    end else begin
      if (sva_take) begin
        sva_since_q <= PHASE_W'(1);
      end else if (sva_since_q != PHASE_W'(CROSSING_CYCLES)) begin
        sva_since_q <= sva_since_q + 1'b1;
      end
      sva_idle_q <= ((sva_held_q != '0) && !ro_tvalid_o) ? sva_idle_q + 1'b1 : '0;
      sva_held_q <= sva_held_q + DERAND_CNT_W'(sva_take) - DERAND_CNT_W'(sva_done);
      sva_waiting_q <= sva_waiting_q + DERAND_CNT_W'(sva_take)
          - DERAND_CNT_W'(sva_first && ro_tready_i);
      if (ro_tvalid_o && ro_tready_i) begin
        sva_in_event_q <= !ro_tlast_o;
      end
      if (sva_take) begin
        sva_order_q[sva_wr_q] <= '{event_num: acc_event_i, lost: sva_lost_q};
        sva_wr_q              <= sva_wr_q + 1'b1;
        sva_lost_q            <= '0;
      end else if (acc_valid_i && (sva_lost_q != '1)) begin
        sva_lost_q <= sva_lost_q + 1'b1;
      end
      if (sva_first && ro_tready_i) begin
        sva_rd_q <= sva_rd_q + 1'b1;
      end
    end
  end

  // Events leave once each, in accept order, with their own header
  `DBK_ASSERT(event_has_accept_a, sva_first |-> (sva_waiting_q != '0), clk_i, rst_ni)
  `DBK_ASSERT(
      event_in_accept_order_a,
      sva_first |-> (ro_tdata_o[HDR0_EVENT_LSB+:EVENT_W] == sva_order_q[sva_rd_q].event_num) && (ro_tdata_o[HDR0_LOST_LSB+:LOST_W] == sva_order_q[sva_rd_q].lost),
      clk_i, rst_ni)
  `DBK_ASSERT(event_done_was_held_a, sva_done |-> (sva_held_q != '0), clk_i, rst_ni)

  // Held events keep the port busy
  `DBK_ASSERT(held_event_progress_a, sva_idle_q < SVA_IDLE_W'(SVA_IDLE_LIMIT), clk_i, rst_ni)

  // An accept is taken whenever a slot is free and the last accept taken is
  // at least a crossing back, and busy tracks the count
  `DBK_ASSERT(accept_taken_when_free_a, acc_valid_i |-> (take == sva_take), clk_i, rst_ni)
  `DBK_ASSERT(busy_below_four_free_a, busy_o == (sva_held_q > DERAND_CNT_W'(SVA_BUSY_LEVEL)),
              clk_i, rst_ni)
  `DBK_ASSERT(free_slots_match_a, free_q == DERAND_CNT_W'(DERAND_SLOTS) - sva_held_q, clk_i, rst_ni)

  // --------------------------------------------------------------------------
  // Latency buffer rows and derandomizer slots
  // --------------------------------------------------------------------------
  // Crossings are numbered here without wrap, from the sequence numbers of the
  // records, so that a row last written 512 crossings before the one asked for
  // is seen. An accept is placed within 256 crossings of the last record. Only
  // rows whose latest record is the crossing asked for are checked, because
  // the buffer itself is not reset and a cut crossing writes no row.
  localparam int SVA_CROSSING_W = 40;

  logic [SVA_CROSSING_W-1:0] sva_last_crossing_q;
  logic                      sva_any_record_q;
  logic [SVA_CROSSING_W-1:0] sva_rec_crossing;
  logic [SVA_CROSSING_W-1:0] sva_acc_crossing;
  logic [SVA_CROSSING_W-1:0] sva_row_given_q      [LATENCY_ROWS];
  logic [SVA_CROSSING_W-1:0] sva_row_stored_q     [LATENCY_ROWS];
  logic [SVA_CROSSING_W-1:0] sva_read_stored_q;
  logic [SVA_CROSSING_W-1:0] sva_event_crossing_q;
  logic [SVA_CROSSING_W-1:0] sva_copy_crossing_q;
  logic [SVA_CROSSING_W-1:0] sva_copy_given;
  logic [     REC_IDX_W-1:0] sva_copy_rows_q;
  logic [     REC_IDX_W-1:0] sva_copy_row_q;
  logic                      sva_copy_last;
  logic [  DERAND_IDX_W-1:0] sva_fill_slot_q;
  logic [  DERAND_IDX_W-1:0] sva_drain_slot_q;
  logic [  DERAND_CNT_W-1:0] sva_filled_q;
  logic [     REC_IDX_W-1:0] sva_slot_rows_q      [DERAND_SLOTS];
  logic [     REC_IDX_W-1:0] sva_read_row_q;
  logic [ DERAND_ADDR_W-1:0] sva_fill_row;
  logic [ DERAND_ADDR_W-1:0] sva_drain_row;

  assign sva_rec_crossing = sva_any_record_q
      ? sva_last_crossing_q + SVA_CROSSING_W'(SEQ_W'(rec_seq_i - sva_last_crossing_q[SEQ_W-1:0]))
      : SVA_CROSSING_W'(rec_seq_i);
  assign sva_acc_crossing = sva_last_crossing_q
      + SVA_CROSSING_W'(signed'(SEQ_W'(acc_seq_i - sva_last_crossing_q[SEQ_W-1:0])));
  assign sva_copy_given = sva_row_given_q[LB_ADDR_W'(sva_copy_crossing_q)];
  assign sva_copy_last = (sva_copy_row_q + 1'b1 == sva_copy_rows_q);
  assign sva_fill_row  = DERAND_ADDR_W'(sva_fill_slot_q) * DERAND_ADDR_W'(MAX_WINDOW)
      + DERAND_ADDR_W'(sva_copy_row_q);
  assign sva_drain_row = DERAND_ADDR_W'(sva_drain_slot_q) * DERAND_ADDR_W'(MAX_WINDOW)
      + DERAND_ADDR_W'(sva_read_row_q);

  // The stored crossing follows the macro port, so that a write lost or
  // misplaced on its way into the buffer leaves the row stale
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_last_crossing_q <= '0;
      sva_any_record_q    <= 1'b0;
      sva_read_stored_q   <= '1;
      for (int row = 0; row < LATENCY_ROWS; row++) begin
        sva_row_given_q[row]  <= '1;
        sva_row_stored_q[row] <= '1;
      end
    end else begin
      if (rec_valid_i) begin
        sva_last_crossing_q                    <= sva_rec_crossing;
        sva_any_record_q                       <= 1'b1;
        sva_row_given_q[LB_ADDR_W'(rec_seq_i)] <= sva_rec_crossing;
      end
      if (u_latency_buffer.en_i && u_latency_buffer.we_i) begin
        sva_row_stored_q[u_latency_buffer.addr_i] <= sva_rec_crossing;
      end
      if (u_latency_buffer.en_i && !u_latency_buffer.we_i) begin
        sva_read_stored_q <= sva_row_stored_q[u_latency_buffer.addr_i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_event_crossing_q <= '0;
      sva_copy_crossing_q  <= '0;
      sva_copy_rows_q      <= '0;
      sva_copy_row_q       <= '0;
      sva_fill_slot_q      <= '0;
      sva_drain_slot_q     <= '0;
      sva_filled_q         <= '0;
      sva_read_row_q       <= '0;
      for (int s = 0; s < DERAND_SLOTS; s++) begin
        sva_slot_rows_q[s] <= '0;
      end
    end else begin
      if (copy_valid_q) begin
        sva_copy_crossing_q <= sva_copy_crossing_q + 1'b1;
        sva_copy_row_q      <= sva_copy_last ? '0 : sva_copy_row_q + 1'b1;
      end
      if (take) begin
        sva_event_crossing_q <= sva_acc_crossing - SVA_CROSSING_W'(l1_latency);
        sva_copy_crossing_q  <= sva_acc_crossing - SVA_CROSSING_W'(l1_latency)
            - SVA_CROSSING_W'(pre);
        sva_copy_rows_q <= REC_IDX_W'(pre) + REC_IDX_W'(post) + 1'b1;
      end

      if (copy_valid_q && sva_copy_last) begin
        sva_slot_rows_q[sva_fill_slot_q] <= sva_copy_rows_q;
        sva_fill_slot_q                  <= sva_fill_slot_q + 1'b1;
      end
      if (sva_done) begin
        sva_drain_slot_q <= sva_drain_slot_q + 1'b1;
        sva_read_row_q   <= '0;
      end else if (ser_grant) begin
        sva_read_row_q <= sva_read_row_q + 1'b1;
      end
      sva_filled_q <= sva_filled_q + DERAND_CNT_W'(copy_valid_q && sva_copy_last)
          - DERAND_CNT_W'(sva_done);
    end
  end

  // Each record copied is the crossing its accept asks for, and the header
  // record is the accepted crossing itself
  `DBK_ASSERT(
      copy_reads_window_a,
      copy_valid_q && (sva_copy_given == sva_copy_crossing_q) |-> (sva_read_stored_q == sva_copy_crossing_q) && (lb_rdata[REC_SEQ_LSB+:SEQ_W] == SEQ_W'(sva_copy_crossing_q)),
      clk_i, rst_ni)
  `DBK_ASSERT(copy_header_is_accepted_a,
              copy_valid_q |-> copy_header_q == (sva_copy_crossing_q == sva_event_crossing_q),
              clk_i, rst_ni)

  // Copies fill a free slot in turn, and the serializer reads only the oldest
  // filled slot, within its window
  `DBK_ASSERT(
      derand_write_free_slot_a,
      copy_valid_q |-> (sva_filled_q != DERAND_CNT_W'(DERAND_SLOTS)) && (copy_addr_q == sva_fill_row) && (copy_last_q == sva_copy_last),
      clk_i, rst_ni)
  `DBK_ASSERT(
      derand_read_held_slot_a,
      ser_grant |-> (sva_filled_q != '0) && (ser_addr == sva_drain_row) && (sva_read_row_q < sva_slot_rows_q[sva_drain_slot_q]),
      clk_i, rst_ni)
`endif

endmodule

// ============================================================================
// fv_readout.sv : proof harness of the derandomizer and descriptor queue
// ============================================================================

module fv_readout
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_readout_pkg::*;
(
    input logic clk_i,

    // Free stimulus
    input logic                     accept_i,
    input logic    [     SEQ_W-1:0] acc_seq_i,
    input logic    [   EVENT_W-1:0] acc_event_i,
    input logic                     record_i,
    input record_t                  rec_i,
    input logic    [     SEQ_W-1:0] rec_seq_i,
    input logic                     cfg_commit_i,
    input logic                     cnt_clear_i,
    input logic                     reg_start_i,
    input logic                     reg_write_i,
    input logic                     reg_high_i,
    input logic    [           5:0] reg_offset_i,
    input logic    [REG_DATA_W-1:0] reg_wdata_i,
    input logic    [           3:0] reg_strb_i,
    input logic                     ro_tready_i
);

  localparam int ORD_W = 5;
  localparam int IDLE_LIMIT = 12;
  localparam int BUSY_LEVEL = DERAND_SLOTS - BUSY_FREE_SLOTS;
  localparam int SINCE_W = 4;
  localparam int COPY_CYCLES = 5;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic             init_q = 1'b1;
  logic             rst_n;
  logic [ORD_W-1:0] pick_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    pick_q <= pick_q;
  end

  assign rst_n = !init_q;

  // ==========================================================================
  // Stimulus: accepts in any cycle, record writes at least a crossing apart
  // ==========================================================================
  // Phase moves can bring accepts together in any pattern, while a crossing
  // cut short by a move writes no record, so records stay nine cycles apart.
  logic               acc_valid;
  logic               rec_valid;
  logic [SINCE_W-1:0] rec_since_q;

  assign acc_valid = accept_i && rst_n;
  assign rec_valid = record_i && (rec_since_q == SINCE_W'(CROSSING_CYCLES)) && rst_n;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      rec_since_q <= SINCE_W'(CROSSING_CYCLES);
    end else if (rec_valid) begin
      rec_since_q <= SINCE_W'(1);
    end else if (rec_since_q != SINCE_W'(CROSSING_CYCLES)) begin
      rec_since_q <= rec_since_q + 1'b1;
    end
  end

  // Register requests to the readout ranges, one at a time, fields held
  reg_req_t reg_req;
  reg_req_t held_q;
  logic     reg_busy_q;
  reg_rsp_t reg_rsp;
  addr_t    reg_addr;

  assign reg_addr = reg_high_i ? (addr_t'(20'h01180) + addr_t'({reg_offset_i[3:0], 2'b00}))
                               : (RO_BASE + addr_t'({reg_offset_i, 2'b00}));

  always_comb begin
    reg_req = held_q;
    reg_req.valid = 1'b0;
    if (reg_start_i && !reg_busy_q && rst_n) begin
      reg_req.valid = 1'b1;
      reg_req.write = reg_write_i;
      reg_req.addr  = reg_addr;
      reg_req.wdata = reg_wdata_i;
      reg_req.strb  = reg_strb_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      held_q     <= '0;
      reg_busy_q <= 1'b0;
    end else begin
      held_q <= reg_req;
      if (reg_req.valid) begin
        reg_busy_q <= 1'b1;
      end else if (reg_rsp.ready) begin
        reg_busy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic [WORD_W-1:0] ro_tdata;
  logic              ro_tvalid;
  logic              ro_tlast;
  logic              busy;

  dbk_readout u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .rec_valid_i (rec_valid),
      .rec_i       (rec_i),
      .rec_seq_i   (rec_seq_i),
      .acc_valid_i (acc_valid),
      .acc_seq_i   (acc_seq_i),
      .acc_event_i (acc_event_i),
      .cfg_commit_i(cfg_commit_i),
      .cnt_clear_i (cnt_clear_i),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp),
      .ro_tdata_o  (ro_tdata),
      .ro_tvalid_o (ro_tvalid),
      .ro_tlast_o  (ro_tlast),
      .ro_tready_i (ro_tready_i),
      .busy_o      (busy)
  );

  // ==========================================================================
  // Reference: slot count, accept order and the picked event
  // ==========================================================================
  logic                    done;
  logic                    first_word;
  logic                    slot_free;
  logic                    spaced;
  logic                    take;
  logic                    drop;
  logic [     SINCE_W-1:0] acc_since_q;
  logic [DERAND_CNT_W-1:0] held_slots_q;
  logic [DERAND_CNT_W-1:0] waiting_q;
  logic                    in_event_q;
  logic [       ORD_W-1:0] in_ord_q;
  logic [       ORD_W-1:0] out_ord_q;
  logic [      LOST_W-1:0] lost_q;
  logic                    tracked_q;
  logic [     EVENT_W-1:0] tracked_event_q;
  logic [      LOST_W-1:0] tracked_lost_q;
  logic [             4:0] idle_q;
  logic [DERAND_CNT_W-1:0] copied_q;
  logic [DERAND_CNT_W-1:0] copied_before_q;
  logic                    follow_q;

  assign done       = ro_tvalid && ro_tready_i && ro_tlast;
  assign first_word = ro_tvalid && !in_event_q;
  assign slot_free  = (held_slots_q != DERAND_CNT_W'(DERAND_SLOTS)) || done;
  assign spaced     = (acc_since_q == SINCE_W'(CROSSING_CYCLES));
  assign take       = acc_valid && slot_free && spaced;
  assign drop       = acc_valid && !take;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      held_slots_q    <= '0;
      waiting_q       <= '0;
      in_event_q      <= 1'b0;
      in_ord_q        <= '0;
      out_ord_q       <= '0;
      lost_q          <= '0;
      tracked_q       <= 1'b0;
      idle_q          <= '0;
      copied_q        <= '0;
      copied_before_q <= '0;
      follow_q        <= 1'b0;
      acc_since_q     <= SINCE_W'(CROSSING_CYCLES);
    end else begin
      if (take) begin
        acc_since_q <= SINCE_W'(1);
      end else if (!spaced) begin
        acc_since_q <= acc_since_q + 1'b1;
      end

      held_slots_q <= held_slots_q + DERAND_CNT_W'(take) - DERAND_CNT_W'(done);
      waiting_q <= waiting_q + DERAND_CNT_W'(take) - DERAND_CNT_W'(first_word && ro_tready_i);

      if (ro_tvalid && ro_tready_i) begin
        in_event_q <= !ro_tlast;
      end

      if (take) begin
        in_ord_q <= in_ord_q + 1'b1;
        lost_q   <= '0;
      end else if (drop && (lost_q != '1)) begin
        lost_q <= lost_q + 1'b1;
      end

      if (take && (in_ord_q == pick_q)) begin
        tracked_q       <= 1'b1;
        tracked_event_q <= acc_event_i;
        tracked_lost_q  <= lost_q;
      end else if (first_word && ro_tready_i && (out_ord_q == pick_q)) begin
        tracked_q <= 1'b0;
      end

      if (first_word && ro_tready_i) begin
        out_ord_q <= out_ord_q + 1'b1;
      end

      idle_q          <= ((held_slots_q != '0) && !ro_tvalid) ? idle_q + 1'b1 : '0;

      // Events whose copy into the derandomizer is complete
      copied_q        <= copied_q + DERAND_CNT_W'(u_dut.push) - DERAND_CNT_W'(done);
      copied_before_q <= copied_q;
      follow_q        <= done && (copied_before_q > DERAND_CNT_W'(1));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // Every event leaves once, in accept order, with its own header
      if (first_word) begin
        assert (waiting_q != '0);
      end
      if (first_word && (out_ord_q == pick_q)) begin
        assert (tracked_q);
        assert (ro_tdata[HDR0_EVENT_LSB+:EVENT_W] == tracked_event_q);
        assert (ro_tdata[HDR0_LOST_LSB+:LOST_W] == tracked_lost_q);
      end
      if (done) begin
        assert (held_slots_q != '0);
      end

      // An accept is taken whenever a slot is free and the last accept taken
      // is at least a crossing back, and a copy never runs when one is taken
      assert (u_dut.u_copy.take == take);
      if (take) begin
        assert (!u_dut.u_copy.job_active_q);
      end

      // A copy ends within COPY_CYCLES of its accept, even when a record
      // write delays one of its reads
      if (u_dut.u_copy.job_active_q) begin
        assert (acc_since_q <= SINCE_W'(COPY_CYCLES));
      end
      cover (u_dut.u_copy.job_active_q && (acc_since_q == SINCE_W'(COPY_CYCLES)));

      // Busy exactly when fewer than four slots are free
      assert (busy == (held_slots_q > DERAND_CNT_W'(BUSY_LEVEL)));

      // The picked event is reached, and an accept is dropped for its spacing
      cover (first_word && ro_tready_i && (out_ord_q == pick_q) && tracked_q);
      cover (acc_valid && slot_free && !spaced);

      // Held events keep the port busy. Once its first word is taken, every
      // word of an event is offered in the next cycle, and an event copied a
      // cycle before the last word of the one ahead follows it directly.
      assert (idle_q < 5'(IDLE_LIMIT));
      if (in_event_q) begin
        assert (ro_tvalid);
      end
      if (follow_q) begin
        assert (ro_tvalid);
      end
      cover (follow_q);
    end
  end

  // ==========================================================================
  // Helper invariants for the induction
  // ==========================================================================
  // Descriptor queue of the serializer
  logic     [DERAND_IDX_W-1:0] queue_rd;
  logic     [DERAND_IDX_W-1:0] queue_wr;
  logic     [DERAND_CNT_W-1:0] queue_count;
  ro_desc_t                    queue_entry [DERAND_SLOTS];

  assign queue_rd    = u_dut.u_ser.u_queue.rd_ptr_q;
  assign queue_wr    = u_dut.u_ser.u_queue.wr_ptr_q;
  assign queue_count = u_dut.u_ser.u_queue.count_q;

  for (genvar e = 0; e < DERAND_SLOTS; e++) begin : g_queue_entry
    assign queue_entry[e] = ro_desc_t'(u_dut.u_ser.u_queue.mem_q[e]);
  end

  // Events not yet started on the port wait, oldest first, as the header in
  // the output register, the header register, the queue entries and the
  // copy job
  logic                    out_pending;
  logic [       ORD_W-1:0] tracked_age;
  logic [       ORD_W-1:0] queue_age;
  logic [DERAND_IDX_W-1:0] tracked_slot;
  logic [   REC_IDX_W-1:0] header_pre_post;
  logic [  REC_WORD_W-1:0] remaining;
  logic [  REC_WORD_W-1:0] blocked;
  logic                    pending;
  logic [   REC_IDX_W-1:0] header_issued;

  assign out_pending = u_dut.u_ser.open_q && u_dut.u_ser.header_seg_q && ro_tvalid
      && (u_dut.u_ser.word_q == '0);
  assign tracked_age = pick_q - out_ord_q;
  assign queue_age = tracked_age - ORD_W'(out_pending) - ORD_W'(u_dut.u_ser.header_valid_q);
  assign tracked_slot = queue_rd + DERAND_IDX_W'(queue_age);

  always_comb begin
    if (rst_n) begin
      assert (held_slots_q <= DERAND_CNT_W'(DERAND_SLOTS));
      assert (held_slots_q == waiting_q + DERAND_CNT_W'(in_event_q));
      assert (u_dut.u_copy.free_q == DERAND_CNT_W'(DERAND_SLOTS) - held_slots_q);
      assert (u_dut.u_copy.alloc_q == queue_wr + DERAND_IDX_W'(u_dut.u_copy.job_active_q));
      assert (queue_wr == queue_rd + DERAND_IDX_W'(queue_count));
      assert (u_dut.u_ser.head_slot_q == queue_rd);
      assert (u_dut.u_copy.lost_q == lost_q);
      assert ((in_ord_q - out_ord_q) == ORD_W'(waiting_q));
      assert (in_event_q == (u_dut.u_ser.open_q && !out_pending));
      assert (queue_count <= DERAND_CNT_W'(DERAND_SLOTS));
      assert (u_dut.u_ser.in_flight_q == 2'(u_dut.u_ser.open_q) + 2'(u_dut.u_ser.header_valid_q));
      assert (held_slots_q == queue_count + DERAND_CNT_W'(u_dut.u_ser.in_flight_q)
              + DERAND_CNT_W'(u_dut.u_copy.job_active_q));

      assert (waiting_q == DERAND_CNT_W'(out_pending) + DERAND_CNT_W'(u_dut.u_ser.header_valid_q)
              + queue_count + DERAND_CNT_W'(u_dut.u_copy.job_active_q));

      // Output register
      if (ro_tvalid) begin
        assert (u_dut.u_ser.open_q);
      end
      assert (u_dut.u_ser.word_q <= u_dut.u_ser.word_last_q);
      if (u_dut.u_ser.header_seg_q) begin
        assert (u_dut.u_ser.word_last_q == REC_WORD_W'(EVENT_HEADER_WORDS - 1));
        assert (!u_dut.u_ser.final_q && !u_dut.u_ser.tau_sent_q);
      end else if (u_dut.u_ser.open_q) begin
        assert ((u_dut.u_ser.word_last_q == REC_WORD_W'(REC_BASE_WORDS - 1))
                || (u_dut.u_ser.word_last_q == REC_WORD_W'(RECORD_WORDS - 1)
                    && u_dut.u_ser.tau_sent_q));
      end
      if (u_dut.u_ser.tlast_q) begin
        assert (ro_tvalid && u_dut.u_ser.final_q);
        assert (u_dut.u_ser.word_q == u_dut.u_ser.word_last_q);
      end else if (ro_tvalid && u_dut.u_ser.final_q) begin
        assert (u_dut.u_ser.word_q != u_dut.u_ser.word_last_q);
      end
      if (u_dut.u_ser.open_q && !ro_tvalid) begin
        assert (!u_dut.u_ser.final_q);
      end

      // Loader and prefetch buffer. The buffer holds the last record of the
      // open event while the header register waits, and otherwise records of
      // the event that the loader reads.
      if (u_dut.u_ser.rd_wait_q) begin
        assert (!u_dut.u_ser.next_valid_q);
      end
      if (u_dut.u_ser.next_valid_q) begin
        assert ((u_dut.u_ser.next_last_q == REC_WORD_W'(REC_BASE_WORDS - 1))
                || (u_dut.u_ser.next_last_q == REC_WORD_W'(RECORD_WORDS - 1)));
      end
      if (u_dut.u_ser.load_active_q) begin
        assert (u_dut.u_ser.load_left_q != '0);
      end
      assert (u_dut.u_ser.load_left_q <= REC_IDX_W'(MAX_WINDOW));
      if (!u_dut.u_ser.header_valid_q && (!u_dut.u_ser.open_q || u_dut.u_ser.final_q)) begin
        assert (!u_dut.u_ser.load_active_q && !u_dut.u_ser.rd_wait_q && !u_dut.u_ser.next_valid_q);
      end
      // Time left for a record read that waits for the derandomizer port. A
      // copy holds the port for the rows it still has to read, and no accept
      // is taken while it runs.
      header_pre_post = REC_IDX_W'(u_dut.u_ser.header_q.pre)
          + REC_IDX_W'(u_dut.u_ser.header_q.post);
      header_issued = u_dut.u_ser.load_active_q ? u_dut.u_ser.load_index_q : header_pre_post + 1'b1;
      remaining = u_dut.u_ser.word_last_q - u_dut.u_ser.word_q;
      blocked = u_dut.u_copy.copy_valid_q ? REC_WORD_W'(1) + REC_WORD_W'(u_dut.u_copy.job_left_q)
          : '0;
      pending = u_dut.u_ser.load_active_q && !u_dut.u_ser.rd_wait_q && !u_dut.u_ser.next_valid_q;
      assert (copied_q == queue_count + DERAND_CNT_W'(u_dut.u_ser.in_flight_q));
      if (u_dut.u_copy.copy_valid_q) begin
        assert (u_dut.u_copy.job_active_q);
      end
      if (u_dut.u_ser.load_active_q && !u_dut.u_ser.header_valid_q) begin
        assert (u_dut.u_ser.open_q && !u_dut.u_ser.final_q);
      end
      if (u_dut.u_ser.open_q && !u_dut.u_ser.final_q && !u_dut.u_ser.header_valid_q && pending)
      begin
        assert (!u_dut.u_ser.header_seg_q);
        assert (remaining >= REC_WORD_W'(2) + blocked);
      end
      if (u_dut.u_ser.open_q && !u_dut.u_ser.final_q && u_dut.u_ser.rd_wait_q
          && (!u_dut.u_ser.header_valid_q || header_issued == '0)) begin
        assert (remaining >= REC_WORD_W'(1));
      end
      if (u_dut.u_ser.header_valid_q && (header_issued == '0) && u_dut.u_ser.open_q
          && u_dut.u_ser.final_q && pending) begin
        assert (remaining >= blocked);
      end
      if (u_dut.u_ser.header_valid_q && (header_issued == '0) && !u_dut.u_ser.open_q) begin
        assert (!u_dut.u_copy.copy_valid_q);
      end
      if (!u_dut.u_ser.header_valid_q && !u_dut.u_ser.load_active_q && (queue_count != '0)
          && (!u_dut.u_ser.open_q || u_dut.u_ser.final_q)) begin
        assert (!u_dut.u_copy.job_active_q);
      end

      // Records of the waiting header's event already read, at most one
      if (u_dut.u_ser.header_valid_q) begin
        assert (header_issued <= REC_IDX_W'(1));
        if (u_dut.u_ser.load_active_q) begin
          assert (u_dut.u_ser.load_left_q + u_dut.u_ser.load_index_q == header_pre_post + 1'b1);
          assert (u_dut.u_ser.load_pre_q == u_dut.u_ser.header_q.pre);
        end
        if (header_issued == REC_IDX_W'(1)) begin
          assert (u_dut.u_ser.rd_wait_q || u_dut.u_ser.next_valid_q);
          assert (!u_dut.u_ser.open_q || u_dut.u_ser.final_q);
          if (u_dut.u_ser.rd_wait_q) begin
            assert (u_dut.u_ser.rd_final_q == (header_pre_post == '0));
            assert (u_dut.u_ser.rd_tau_q == (u_dut.u_ser.header_q.pre == '0));
          end
          if (u_dut.u_ser.next_valid_q) begin
            assert (u_dut.u_ser.next_final_q == (header_pre_post == '0));
            assert ((u_dut.u_ser.next_last_q == REC_WORD_W'(RECORD_WORDS - 1))
                    == (u_dut.u_ser.header_q.pre == '0));
          end
        end else if (u_dut.u_ser.open_q && !u_dut.u_ser.final_q) begin
          assert (u_dut.u_ser.rd_wait_q || u_dut.u_ser.next_valid_q);
          if (u_dut.u_ser.rd_wait_q) begin
            assert (u_dut.u_ser.rd_final_q);
          end
          if (u_dut.u_ser.next_valid_q) begin
            assert (u_dut.u_ser.next_final_q);
          end
        end else begin
          assert (!u_dut.u_ser.rd_wait_q && !u_dut.u_ser.next_valid_q);
        end
      end
      if (!u_dut.u_ser.header_valid_q && u_dut.u_ser.open_q && !u_dut.u_ser.final_q) begin
        assert (u_dut.u_ser.rd_wait_q || u_dut.u_ser.next_valid_q || u_dut.u_ser.load_active_q);
        if (u_dut.u_ser.rd_wait_q) begin
          assert (u_dut.u_ser.rd_final_q == !u_dut.u_ser.load_active_q);
        end
        if (u_dut.u_ser.next_valid_q) begin
          assert (u_dut.u_ser.next_final_q == !u_dut.u_ser.load_active_q);
        end
      end

      // Window spans of the registers, the copy job and every queued entry
      assert ({1'b0, u_dut.u_regs.window_active_q[WINDOW_W-1:0]}
              + {1'b0, u_dut.u_regs.window_active_q[2*WINDOW_W-1:WINDOW_W]} <= 3'd2);
      assert ({1'b0, u_dut.u_regs.window_shadow_q[WINDOW_W-1:0]}
              + {1'b0, u_dut.u_regs.window_shadow_q[2*WINDOW_W-1:WINDOW_W]} <= 3'd2);
      assert ({1'b0, u_dut.u_copy.job_pre_q} + {1'b0, u_dut.u_copy.job_post_q} <= 3'd2
              || !u_dut.u_copy.job_active_q);
      for (int entry = 0; entry < DERAND_SLOTS; entry++) begin
        if (DERAND_IDX_W'(DERAND_IDX_W'(entry) - queue_rd) < queue_count
            || queue_count == DERAND_CNT_W'(DERAND_SLOTS)) begin
          assert ({1'b0, queue_entry[entry].pre} + {1'b0, queue_entry[entry].post} <= 3'd2);
        end
      end
      if (u_dut.u_copy.job_active_q) begin
        assert (u_dut.u_copy.job_left_q + u_dut.u_copy.job_index_q
                == REC_IDX_W'(u_dut.u_copy.job_pre_q) + REC_IDX_W'(u_dut.u_copy.job_post_q)
                + 1'b1);
      end
      if (u_dut.u_ser.header_valid_q) begin
        assert ({1'b0, u_dut.u_ser.header_q.pre} + {1'b0, u_dut.u_ser.header_q.post} <= 3'd2);
      end

      // Copy job
      assert (u_dut.u_copy.job_left_q <= REC_IDX_W'(MAX_WINDOW));
      if (!u_dut.u_copy.job_active_q) begin
        assert (u_dut.u_copy.job_left_q == '0);
        assert (!u_dut.u_copy.copy_valid_q);
      end
      if (u_dut.u_copy.job_active_q && (u_dut.u_copy.job_left_q == '0)) begin
        assert (u_dut.u_copy.copy_valid_q && u_dut.u_copy.copy_last_q);
      end
      if (u_dut.u_copy.copy_valid_q && u_dut.u_copy.copy_last_q) begin
        assert (u_dut.u_copy.job_left_q == '0);
      end
      assert (acc_since_q >= SINCE_W'(1) && acc_since_q <= SINCE_W'(CROSSING_CYCLES));
      assert (rec_since_q >= SINCE_W'(1) && rec_since_q <= SINCE_W'(CROSSING_CYCLES));
      assert (u_dut.u_copy.spacing_q == (spaced ? '0 : PHASE_W'(CROSSING_CYCLES) - acc_since_q));

      if (u_dut.u_copy.job_active_q) begin
        assert (u_dut.u_copy.job_slot_q == queue_wr);
      end
      if (tracked_q) begin
        assert (tracked_age < ORD_W'(waiting_q));
        if (out_pending && (tracked_age == '0)) begin
          assert (ro_tdata[HDR0_EVENT_LSB+:EVENT_W] == tracked_event_q);
          assert (ro_tdata[HDR0_LOST_LSB+:LOST_W] == tracked_lost_q);
        end else if (u_dut.u_ser.header_valid_q && (tracked_age == ORD_W'(out_pending))) begin
          assert (u_dut.u_ser.header_q.event_num == tracked_event_q);
          assert (u_dut.u_ser.header_q.lost == tracked_lost_q);
        end else if (u_dut.u_copy.job_active_q && (tracked_age == ORD_W'(waiting_q - 1'b1))) begin
          assert (u_dut.u_copy.job_event_q == tracked_event_q);
          assert (u_dut.u_copy.job_lost_q == tracked_lost_q);
        end else begin
          assert (queue_entry[tracked_slot].event_num == tracked_event_q);
          assert (queue_entry[tracked_slot].lost == tracked_lost_q);
        end
      end else begin
        assert (ORD_W'(pick_q - out_ord_q) >= ORD_W'(waiting_q));
      end
    end
  end

endmodule

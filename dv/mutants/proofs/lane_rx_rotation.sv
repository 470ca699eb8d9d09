// ============================================================================
// lane_rx_rotation.sv : lane receiver copies equal up to slot rotation
// ============================================================================

// Frame buffer with its rows visible to the miter. Same timing as the RAM
// wrapper: one-cycle read, and a read of a row written in the same cycle
// returns the old word.
module dbk_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [WIDTH-1:0]            rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule

// The gate copy holds the mutated read-slot reset. Both copies get the same
// inputs. Status, state and counters must be equal in every cycle, and the
// read data wherever it carries a delivered frame word (the cycle after a
// buffer read of word 0 to 8, outside reset). The gate's write and read slots may run one
// slot behind the gold's, and the induction invariants say so: r is the
// write-slot offset and d the read-slot offset, with (r, d) one of (0, 0),
// (0, 3) before the first delivery, and (3, 3) after a lock drop in that
// state. Buffer rows written since the last reset or that drop are equal up
// to the rotation, and every row that a delivery can read is such a row.
module miter_top
  import dbk_pkg::*;
  import dbk_link_pkg::*;
(
    input logic clk_i,

    // Free stimulus
    input logic                        rst_ni,
    input logic                        valid_i,
    input lane_word_t                  data_i,
    input logic                        enable_i,
    input logic       [   LIMIT_W-1:0] lock_good_i,
    input logic       [   LIMIT_W-1:0] lock_bad_i,
    input logic       [   LIMIT_W-1:0] bcn_limit_i,
    input logic                        decide_i,
    input logic       [     TAG_W-1:0] expected_i,
    input logic                        read_en_i,
    input logic       [WORD_IDX_W-1:0] read_word_i,
    input logic                        cnt_clear_i
);

  localparam int ROWS = BUFFER_ROWS;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  assign rst_n = rst_ni && !init_q;

  // The link receiver reads words 0 to 8 of a slot
  always_comb assume (read_word_i <= WORD_IDX_W'(LAST_WORD));

  // ==========================================================================
  // Copies
  // ==========================================================================
  lane_word_t     gold_rdata;
  lane_status_e   gold_status;
  lane_state_e    gold_state;
  lane_counters_t gold_counters;
  lane_word_t     gate_rdata;
  lane_status_e   gate_status;
  lane_state_e    gate_state;
  lane_counters_t gate_counters;

  dbk_lane_rx u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .valid_i    (valid_i),
      .data_i     (data_i),
      .enable_i   (enable_i),
      .lock_good_i(lock_good_i),
      .lock_bad_i (lock_bad_i),
      .bcn_limit_i(bcn_limit_i),
      .decide_i   (decide_i),
      .expected_i (expected_i),
      .read_en_i  (read_en_i),
      .read_word_i(read_word_i),
      .cnt_clear_i(cnt_clear_i),
      .rdata_o    (gold_rdata),
      .status_o   (gold_status),
      .state_o    (gold_state),
      .counters_o (gold_counters)
  );

  dbk_lane_rx_gate u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .valid_i    (valid_i),
      .data_i     (data_i),
      .enable_i   (enable_i),
      .lock_good_i(lock_good_i),
      .lock_bad_i (lock_bad_i),
      .bcn_limit_i(bcn_limit_i),
      .decide_i   (decide_i),
      .expected_i (expected_i),
      .read_en_i  (read_en_i),
      .read_word_i(read_word_i),
      .cnt_clear_i(cnt_clear_i),
      .rdata_o    (gate_rdata),
      .status_o   (gate_status),
      .state_o    (gate_state),
      .counters_o (gate_counters)
  );

  // ==========================================================================
  // Internal state of both copies
  // ==========================================================================
  slot_meta_t                              gold_meta  [NUM_SLOTS];
  slot_meta_t                              gate_meta  [NUM_SLOTS];
  logic       [      ROWS-1:0][WORD_W-1:0] gold_mem;
  logic       [      ROWS-1:0][WORD_W-1:0] gate_mem;
  logic       [SLOT_IDX_W-1:0]             r;
  logic       [SLOT_IDX_W-1:0]             d;
  logic                                    gold_write;
  logic       [     ROW_W-1:0]             gold_waddr;
  logic                                    read_q;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_meta
    assign gold_meta[s] = u_gold.meta_q[s];
    assign gate_meta[s] = u_gate.meta_q[s];
  end

  assign gold_mem   = u_gold.u_buffer.mem_q;
  assign gate_mem   = u_gate.u_buffer.mem_q;
  assign r          = u_gate.wslot_q - u_gold.wslot_q;
  assign d          = u_gate.rd_slot_q - u_gold.rd_slot_q;
  assign gold_write = u_gold.in_valid_q && (u_gold.framed || u_gold.marker_match);
  assign gold_waddr = u_gold.waddr;

  // Rows written since the last reset or the lock drop that rotated the
  // slots, in gold row numbers
  logic [ROWS-1:0] written_q;
  logic            rotate;

  assign rotate = (r == '0) && (d != '0) && u_gold.leave_locked && !u_gold.deliver;

  always_ff @(posedge clk_i) begin
    if (!rst_n || rotate) begin
      written_q <= '0;
    end else if (gold_write) begin
      written_q[gold_waddr] <= 1'b1;
    end
  end

  // A buffer read of gold in the previous cycle
  always_ff @(posedge clk_i) begin
    read_q <= rst_n && read_en_i && u_gold.rd_hit_q;
  end

  function automatic int rotated(input int row, input logic [SLOT_IDX_W-1:0] offset);
    int slot;
    slot = row / WORDS_PER_FRAME;
    return ((slot + int'(offset)) % NUM_SLOTS) * WORDS_PER_FRAME + row % WORDS_PER_FRAME;
  endfunction

  function automatic int first_row(input logic side);
    return side ? MARKER_WORDS - 1 : 0;
  endfunction

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    assert (gate_status == gold_status);
    assert (gate_state == gold_state);
    assert (gate_counters == gold_counters);
    if (read_q && rst_n) begin
      assert (gate_rdata == gold_rdata);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // They hold in reset as well, where the reset registers show their reset
  // values and the others keep theirs.
  always_comb begin
    // Slot offsets
    assert (((r == '0) && (d == '0)) || ((r == '0) && (d == '1)) || ((r == '1) && (d == '1)));
    if ((r == '0) && (d == '1)) begin
      assert (!u_gold.rd_hit_q);
    end

    // Registers outside the slots
    assert (u_gate.in_valid_q == u_gold.in_valid_q);
    assert (u_gate.in_data_q == u_gold.in_data_q);
    assert (u_gate.run_crc_q == u_gold.run_crc_q);
    assert (u_gate.run_crc1_q == u_gold.run_crc1_q);
    assert (u_gate.run_crc2_q == u_gold.run_crc2_q);
    assert (u_gate.nibble1_q == u_gold.nibble1_q);
    assert (u_gate.nibble2_q == u_gold.nibble2_q);
    assert (u_gate.history_q == u_gold.history_q);
    assert (u_gate.state_q == u_gold.state_q);
    assert (u_gate.collect_q == u_gold.collect_q);
    assert (u_gate.pos_q == u_gold.pos_q);
    assert (u_gate.good_count_q == u_gold.good_count_q);
    assert (u_gate.bad_count_q == u_gold.bad_count_q);
    assert (u_gate.crc_q == u_gold.crc_q);
    assert (u_gate.crc_rx_q == u_gold.crc_rx_q);
    assert (u_gate.marker_err_q == u_gold.marker_err_q);
    assert (u_gate.tag_q == u_gold.tag_q);
    assert (u_gate.word1_q == u_gold.word1_q);
    assert (u_gate.word2_q == u_gold.word2_q);
    assert (u_gate.cand0_q == u_gold.cand0_q);
    assert (u_gate.cand1_q == u_gold.cand1_q);
    assert (u_gate.bcn_run_q == u_gold.bcn_run_q);
    assert (u_gate.prelock_q == u_gold.prelock_q);
    assert (u_gate.rd_side_q == u_gold.rd_side_q);
    assert (u_gate.rd_hit_q == u_gold.rd_hit_q);
    assert (u_gate.side_sel_q == u_gold.side_sel_q);
    assert (u_gate.side_word1_q == u_gold.side_word1_q);
    assert (u_gate.status_q == u_gold.status_q);
    assert (u_gate.status_new_q == u_gold.status_new_q);
    assert (u_gate.counters_q == u_gold.counters_q);

    // Slot states, rotated. A lock drop clears only the full flags, so the
    // other fields matter only in full slots.
    for (int s = 0; s < NUM_SLOTS; s++) begin
      assert (gate_meta[(s+int'(r))%NUM_SLOTS].full == gold_meta[s].full);
      if (gold_meta[s].full) begin
        assert (gate_meta[(s+int'(r))%NUM_SLOTS] == gold_meta[s]);
      end
    end

    // Rows written since the rotation are equal up to it
    for (int row = 0; row < ROWS; row++) begin
      if (rst_n && written_q[row]) begin
        assert (gate_mem[rotated(row, r)] == gold_mem[row]);
      end
    end

    // Gold design rules that the induction needs
    assert (!gold_meta[u_gold.wslot_q].full);
    assert (u_gold.pos_q <= POS_W'(LAST_WORD));
    if (u_gold.collect_q) begin
      assert (u_gold.state_q == LANE_HUNT);
    end
    if (u_gold.state_q != LANE_LOCKED) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        assert (!gold_meta[s].full);
      end
    end
    if (!u_gold.framed) begin
      assert (u_gold.pos_q == '0);
    end

    // Every row a delivery can read has been written since the rotation
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        if (gold_meta[s].full && (w >= first_row(gold_meta[s].side))) begin
          assert (written_q[s*WORDS_PER_FRAME+w]);
        end
      end
    end
    for (int w = 0; w < WORDS_PER_FRAME; w++) begin
      if (u_gold.rd_hit_q && (w >= first_row(u_gold.rd_side_q))) begin
        assert (written_q[int'(u_gold.rd_slot_q)*WORDS_PER_FRAME+w]);
      end
      if (u_gold.framed && (w >= first_row(u_gold.collect_q)) && (w < int'(u_gold.pos_q))) begin
        assert (written_q[int'(u_gold.wslot_q)*WORDS_PER_FRAME+w]);
      end
    end
  end

endmodule

// ============================================================================
// fv_lane_slots.sv : proof harness of the lane frame slots
// ============================================================================

module fv_lane_slots
  import dbk_pkg::*;
  import dbk_link_pkg::*;
(
    input logic clk_i,

    // Free stimulus
    input logic                        valid_i,
    input lane_word_t                  data_i,
    input logic                        enable_i,
    input logic                        decide_i,
    input logic       [     TAG_W-1:0] expected_i,
    input logic                        read_en_i,
    input logic       [WORD_IDX_W-1:0] read_word_i,
    input logic                        cnt_clear_i
);

  // ==========================================================================
  // Reset and constant settings
  // ==========================================================================
  logic               init_q = 1'b1;
  logic               rst_n;
  logic [LIMIT_W-1:0] lock_good_q;
  logic [LIMIT_W-1:0] lock_bad_q;
  logic [LIMIT_W-1:0] bcn_limit_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    lock_good_q <= lock_good_q;
    lock_bad_q  <= lock_bad_q;
    bcn_limit_q <= bcn_limit_q;
  end

  assign rst_n = !init_q;

  always_comb begin
    assume (lock_good_q != '0);
    assume (lock_bad_q != '0);
    assume (bcn_limit_q != '0);
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  lane_word_t     rdata;
  lane_status_e   status;
  lane_state_e    state;
  lane_counters_t counters;

  dbk_lane_rx u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .valid_i    (valid_i),
      .data_i     (data_i),
      .enable_i   (enable_i),
      .lock_good_i(lock_good_q),
      .lock_bad_i (lock_bad_q),
      .bcn_limit_i(bcn_limit_q),
      .decide_i   (decide_i),
      .expected_i (expected_i),
      .read_en_i  (read_en_i),
      .read_word_i(read_word_i),
      .cnt_clear_i(cnt_clear_i),
      .rdata_o    (rdata),
      .status_o   (status),
      .state_o    (state),
      .counters_o (counters)
  );

  // ==========================================================================
  // Reference: kept frames with their keep order
  // ==========================================================================
  // The model is the lane checker that dv/checkers binds into every lane
  // receiver. It takes keep, delivery and leaving LOCKED from the design and
  // follows the specification for which frames stay held and in which order.
  // Frames are identified by the slot that holds them.
  localparam int STAMP_W = 8;

  logic                  deliver;
  logic [SLOT_IDX_W-1:0] write_slot;
  logic [SLOT_IDX_W-1:0] sel_slot;
  logic [ NUM_SLOTS-1:0] alive;
  logic [     TAG_W-1:0] held_tag       [NUM_SLOTS];
  logic [ NUM_SLOTS-1:0] dying;
  logic [ NUM_SLOTS-1:0] match;
  logic [   STAMP_W-1:0] age            [NUM_SLOTS];
  logic                  delivered;
  logic [           1:0] free_reads;
  logic                  prelock_window;

  assign deliver        = u_dut.deliver;
  assign write_slot     = u_dut.wslot_q;
  assign sel_slot       = u_dut.sel_slot;
  assign alive          = u_dut.u_lane_rx_chk.alive_q;
  assign held_tag       = u_dut.u_lane_rx_chk.held_tag_q;
  assign dying          = u_dut.u_lane_rx_chk.dying;
  assign match          = u_dut.u_lane_rx_chk.match;
  assign age            = u_dut.u_lane_rx_chk.age;

  assign delivered      = u_dut.u_lane_rx_chk.delivered_q;
  assign free_reads     = u_dut.u_lane_rx_chk.free_reads_q;
  assign prelock_window = u_dut.u_lane_rx_chk.prelock_window;

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // A delivered slot holds a kept frame of the expected tag, delivered once
      if (deliver) begin
        assert (decide_i && (state == LANE_LOCKED));
        assert (alive[sel_slot]);
        assert (held_tag[sel_slot] == expected_i);
        assert (!dying[sel_slot]);
      end

      // It is the oldest such frame
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (deliver && match[slot] && (SLOT_IDX_W'(slot) != sel_slot)) begin
          assert (age[slot] < age[sel_slot]);
        end
      end

      // A matching frame is never passed over
      if (decide_i && (state == LANE_LOCKED) && (match != '0)) begin
        assert (deliver);
      end

      // The first reads after a lock that find no frame are unlocked
      if (decide_i && enable_i && (state == LANE_LOCKED) && (match == '0)) begin
        assert ((u_dut.status == STATUS_UNLOCKED) == prelock_window);
        assert ((u_dut.status == STATUS_BCN) || (u_dut.status == STATUS_ALIGN) || prelock_window);
      end
    end
  end

  // ==========================================================================
  // Helper invariants for the induction
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      assert (state inside {LANE_HUNT, LANE_VERIFY, LANE_LOCKED});
      assert (u_dut.pos_q <= POS_W'(LAST_WORD));
      if (u_dut.collect_q) begin
        assert (state == LANE_HUNT);
      end
      assert (!alive[write_slot]);
      assert (free_reads <= 2'(PRELOCK_READS));
      if (state == LANE_LOCKED) begin
        assert (u_dut.prelock_q == (delivered ? 2'd0 : 2'(PRELOCK_READS) - free_reads));
      end else begin
        assert (u_dut.prelock_q == 2'(PRELOCK_READS));
        assert (!delivered && (free_reads == '0));
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        assert (alive[slot] == u_dut.meta_q[slot].full);
        if (alive[slot]) begin
          assert (held_tag[slot] == u_dut.meta_q[slot].tag);
          assert (age[slot] == STAMP_W'(SLOT_IDX_W'(write_slot - SLOT_IDX_W'(slot))));
          assert (age[slot] != '0);
          assert (state == LANE_LOCKED);
        end
      end
    end
  end

endmodule

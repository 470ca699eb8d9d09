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

  localparam int STAMP_W = 8;
  localparam int KEEP_SPAN = NUM_SLOTS - 1;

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
  // Frames are identified by the slot that holds them. Keep, delivery and
  // leaving LOCKED are taken from the design; which frames stay held, and
  // their order, follow the specification.
  logic                  keep;
  logic                  complete_locked;
  logic                  leave;
  logic                  deliver;
  logic [SLOT_IDX_W-1:0] write_slot;
  logic [SLOT_IDX_W-1:0] sel_slot;
  logic [   STAMP_W-1:0] kept_q;
  logic [ NUM_SLOTS-1:0] alive_q;
  logic [   STAMP_W-1:0] stamp_q         [NUM_SLOTS];
  logic [     TAG_W-1:0] tag_q           [NUM_SLOTS];
  logic [ NUM_SLOTS-1:0] dying;
  logic [ NUM_SLOTS-1:0] match;
  logic [   STAMP_W-1:0] age             [NUM_SLOTS];

  assign complete_locked = u_dut.frame_end && (state == LANE_LOCKED);
  assign leave           = u_dut.leave_locked;
  assign keep            = u_dut.keep_frame && !leave;
  assign deliver         = u_dut.deliver;
  assign write_slot      = u_dut.wslot_q;
  assign sel_slot        = u_dut.sel_slot;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      age[slot]   = kept_q - stamp_q[slot];
      dying[slot] = complete_locked && alive_q[slot] && (age[slot] == STAMP_W'(KEEP_SPAN));
      match[slot] = alive_q[slot] && (tag_q[slot] == expected_i) && !dying[slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      kept_q  <= '0;
      alive_q <= '0;
    end else if (leave) begin
      alive_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (keep && (age[slot] == STAMP_W'(KEEP_SPAN))) begin
          alive_q[slot] <= 1'b0;
        end
      end
      if (deliver) begin
        alive_q[sel_slot] <= 1'b0;
      end
      if (keep) begin
        alive_q[write_slot] <= 1'b1;
        stamp_q[write_slot] <= kept_q;
        tag_q[write_slot]   <= u_dut.tag_q;
        kept_q              <= kept_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // A delivered slot holds a kept frame of the expected tag, delivered once
      if (deliver) begin
        assert (decide_i && (state == LANE_LOCKED));
        assert (alive_q[sel_slot]);
        assert (tag_q[sel_slot] == expected_i);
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
      assert (!alive_q[write_slot]);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        assert (alive_q[slot] == u_dut.meta_q[slot].full);
        if (alive_q[slot]) begin
          assert (tag_q[slot] == u_dut.meta_q[slot].tag);
          assert (age[slot] == STAMP_W'(SLOT_IDX_W'(write_slot - SLOT_IDX_W'(slot))));
          assert (age[slot] != '0);
          assert (state == LANE_LOCKED);
        end
      end
    end
  end

endmodule

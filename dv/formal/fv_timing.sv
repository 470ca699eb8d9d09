// ============================================================================
// fv_timing.sv : proof harness of the crossing flywheel
// ============================================================================

module fv_timing
  import dbk_pkg::*;
(
    input logic clk_i,

    // Free stimulus
    input logic             bc_strobe_i,
    input logic             orbit_i,
    input logic             l1a_i,
    input logic             ecr_i,
    input logic             accept_enable_i,
    input logic             cnt_clear_i,
    input logic [BCN_W-1:0] orbit_length_i
);

  localparam int CONFIRM_W = 4;
  localparam int OFFSET_W = 4;
  localparam int ERROR_W = 16;
  localparam int HISTORY = CROSSING_CYCLES + 1;

  // ==========================================================================
  // Reset and settings
  // ==========================================================================
  logic                 init_q = 1'b1;
  logic                 rst_n;
  logic [CONFIRM_W-1:0] confirm_q;
  logic [ OFFSET_W-1:0] offset_q;

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    confirm_q <= confirm_q;
    offset_q  <= offset_q;
  end

  assign rst_n = !init_q;

  // ORBIT_LENGTH is written only in IDLE, and the timing unit does not see the
  // run state, so it may change in any cycle within its range. A single strobe
  // or marker moves the phase by design when STROBE_CONFIRM is 1.
  always_comb begin
    assume (orbit_length_i >= BCN_W'(ORBIT_LENGTH_MIN));
    assume (confirm_q >= CONFIRM_W'(2));
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                    xing_start;
  logic      [PHASE_W-1:0] phase;
  xing_tag_t               xing_tag;
  logic                    boundary;
  logic                    acc_valid;
  logic      [  SEQ_W-1:0] acc_seq;
  logic      [EVENT_W-1:0] acc_event;
  logic                    phase_locked;
  logic                    orbit_locked;
  logic      [  BCN_W-1:0] bcn;
  logic      [ORBIT_W-1:0] orbit_count;
  logic      [EVENT_W-1:0] event_count;
  logic      [ERROR_W-1:0] strobe_errors;
  logic      [ERROR_W-1:0] orbit_errors;

  dbk_timing #(
      .CONFIRM_W(CONFIRM_W),
      .OFFSET_W (OFFSET_W),
      .ERROR_W  (ERROR_W)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .bc_strobe_i     (bc_strobe_i),
      .orbit_i         (orbit_i),
      .l1a_i           (l1a_i),
      .ecr_i           (ecr_i),
      .orbit_length_i  (orbit_length_i),
      .strobe_confirm_i(confirm_q),
      .bcn_offset_i    (offset_q),
      .accept_enable_i (accept_enable_i),
      .cnt_clear_i     (cnt_clear_i),
      .xing_start_o    (xing_start),
      .phase_o         (phase),
      .xing_tag_o      (xing_tag),
      .boundary_o      (boundary),
      .acc_valid_o     (acc_valid),
      .acc_seq_o       (acc_seq),
      .acc_event_o     (acc_event),
      .phase_locked_o  (phase_locked),
      .orbit_locked_o  (orbit_locked),
      .bcn_o           (bcn),
      .orbit_count_o   (orbit_count),
      .event_count_o   (event_count),
      .strobe_errors_o (strobe_errors),
      .orbit_errors_o  (orbit_errors)
  );

  // ==========================================================================
  // Reference: pin history, expected phase and crossing number
  // ==========================================================================
  logic [  HISTORY:1] strobe_hist_q;
  logic               orbit_pin_q;
  logic [PHASE_W-1:0] ref_phase_q;
  logic               started_q;
  logic               marker;
  logic               strobe_move_allowed;
  logic [  BCN_W-1:0] bcn_next;
  logic               marker_move;

  // Pin history, bit n holding the pin n cycles ago
  always_ff @(posedge clk_i) begin
    if (init_q) begin
      strobe_hist_q <= '0;
      orbit_pin_q   <= 1'b0;
    end else begin
      strobe_hist_q <= {strobe_hist_q[HISTORY-1:1], bc_strobe_i};
      orbit_pin_q   <= orbit_i;
    end
  end

  // A crossing may start off schedule only on a strobe that had a strobe one
  // crossing earlier at the same position
  assign strobe_move_allowed = strobe_hist_q[1] && strobe_hist_q[HISTORY];
  assign marker              = xing_start && orbit_pin_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      ref_phase_q <= '0;
      started_q   <= 1'b0;
    end else if (xing_start) begin
      ref_phase_q <= PHASE_W'(1);
      started_q   <= 1'b1;
    end else if (phase_locked) begin
      ref_phase_q <= (ref_phase_q == PHASE_W'(CROSSING_CYCLES - 1)) ? '0 : ref_phase_q + 1'b1;
    end
  end

  dbk_timing_ref #(
      .CONFIRM_W(CONFIRM_W)
  ) u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .xing_start_i    (xing_start),
      .phase_locked_i  (phase_locked),
      .orbit_locked_i  (orbit_locked),
      .marker_i        (marker),
      .bcn_i           (bcn),
      .orbit_length_i  (orbit_length_i),
      .strobe_confirm_i(confirm_q),
      .bcn_next_o      (bcn_next),
      .marker_move_o   (marker_move)
  );

`ifdef FV_DROP_COVER
  // Drop cover stimulus. The drop takes two orbits of 16 crossings or more,
  // so the cover keeps the phase after acquisition and limits ORBIT_LENGTH to
  // 16 and 17 to leave the solver few choices over 300 steps.
  always_comb begin
    assume (!l1a_i && !ecr_i && !accept_enable_i && !cnt_clear_i);
    assume (orbit_length_i <= BCN_W'(ORBIT_LENGTH_MIN + 1));
    if (started_q) begin
      assume (!bc_strobe_i);
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [BCN_W-1:0] bcn_past_q;
  logic             xing_past_q;
  logic             bcn_move_q;
  logic [BCN_W-1:0] bcn_expected_q;

  always_ff @(posedge clk_i) begin
    bcn_past_q     <= bcn;
    xing_past_q    <= xing_start && started_q && rst_n;
    bcn_move_q     <= marker_move;
    bcn_expected_q <= bcn_next;
  end

  always_comb begin
    if (rst_n && started_q) begin
      // The phase runs on and a crossing starts every nine cycles
      assert (xing_start || (ref_phase_q != '0));
      assert (phase == (xing_start ? '0 : ref_phase_q));

`ifndef FV_DROP_COVER
      // A confirmed phase move is reached
      cover (xing_start && (ref_phase_q != '0));
`else
      // An orbit wrap drops a candidate that the orbit never reached
      cover (u_ref.orbit_wrap && u_ref.cand_valid_q && !u_ref.cand_renewed_q
             && (bcn < u_ref.cand_bcn_q));
`endif

      // An off-schedule crossing start needs a confirmed strobe
      if (xing_start && (ref_phase_q != '0)) begin
        assert (strobe_move_allowed);
      end

      // A crossing that starts under a settled ORBIT_LENGTH has a BCN below it
      if (xing_start && (orbit_length_i == u_ref.length_q)
          && (u_ref.length_q == u_ref.length_before_q)) begin
        assert (u_dut.bcn_cur <= orbit_length_i - 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n && !init_q) begin
      // The crossing number moves only at a crossing start, by one, unless
      // a confirmed or first marker sets it to zero
      if (!xing_past_q) begin
        assert (bcn == bcn_past_q || !started_q);
      end else if (bcn_move_q) begin
        assert (bcn == '0);
      end else begin
        assert (bcn == bcn_expected_q);
      end
    end
  end

  // ==========================================================================
  // Helper invariants for the induction
  // ==========================================================================
  logic settled_q;

  always_ff @(posedge clk_i) begin
    settled_q <= !init_q;
  end

  always_comb begin
    if (rst_n && settled_q) begin
      assert (started_q == phase_locked);
      assert (u_dut.phase_q <= PHASE_W'(CROSSING_CYCLES - 1));
      assert (u_dut.last_bcn_q == u_ref.length_q - 1'b1);
      assert (u_ref.length_q >= BCN_W'(ORBIT_LENGTH_MIN));
      assert (u_ref.length_before_q >= BCN_W'(ORBIT_LENGTH_MIN));
      assert (u_ref.start_q == u_dut.event_pending_q);
      assert (!u_dut.confirm_single_q);
      if (orbit_locked) begin
        assert (phase_locked);
      end
      if (phase_locked) begin
        assert (ref_phase_q == u_dut.phase_q);
        assert (u_dut.bcn_next_q == bcn_next);
        assert (u_dut.wrap_pending_q == (bcn >= u_ref.orbit_length - 1'b1));
      end else begin
        assert (!u_dut.strobe_cand_valid_q);
        assert (bcn == '0);
        assert (u_dut.bcn_next_q == '0);
      end

      // Orbit candidate of the design against the reference. The design drops
      // a candidate whose BCN passes without a marker, the reference at the
      // next wrap.
      if (u_ref.cand_valid_q) begin
        assert (orbit_locked);
        assert (u_ref.cand_bcn_q != '0);
        assert (u_ref.cand_count_q != '0);
        assert (u_ref.cand_count_q < confirm_q);
        assert (u_ref.cand_renewed_q == (bcn >= u_ref.cand_bcn_q) || !u_dut.orbit_cand_valid_q);
      end
      if (u_dut.orbit_cand_valid_q) begin
        assert (u_ref.cand_valid_q && (u_ref.cand_bcn_q == u_dut.orbit_cand_bcn_q));
        assert (u_ref.cand_count_q == u_dut.orbit_cand_count_q);
        assert (u_ref.cand_renewed_q == u_dut.orbit_cand_renewed_q);
      end else if (u_ref.cand_valid_q) begin
        assert (!u_ref.cand_renewed_q && (bcn >= u_ref.cand_bcn_q));
      end
      if (u_dut.strobe_cand_valid_q) begin
        assert (u_dut.strobe_cand_count_q != '0);
        assert (u_dut.strobe_cand_phase_q <= PHASE_W'(CROSSING_CYCLES - 1));
        assert (u_dut.strobe_cand_phase_q != '0);
        for (int distance = 1; distance <= CROSSING_CYCLES; distance++) begin
          if (((int'(u_dut.phase_q) - int'(u_dut.strobe_cand_phase_q) + CROSSING_CYCLES)
               % CROSSING_CYCLES) == (distance % CROSSING_CYCLES)) begin
            assert (strobe_hist_q[distance+1]);
          end
        end
      end
    end
  end

endmodule

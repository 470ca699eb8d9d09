// ============================================================================
// dbk_cov_ctrl.sv : register, run-state, timing and spy cover points
// ============================================================================

module dbk_cov_ctrl
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input run_state_e run_state_i,
    input logic       commit_i,

    // Timing port as taken by the block
    input logic xing_start_i,
    input logic accept_i,
    input logic orbit_i,
    input logic ecr_i,

    // APB port
    input logic                  pclk_i,
    input logic                  presetn_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [REG_ADDR_W-1:0] paddr_i,
    input logic [          31:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  pready_i,
    input logic                  pslverr_i,
    input logic                  core_up_i,

    // Spies and playback
    input logic in_armed_i,
    input logic out_armed_i,
    input logic playback_i,
    input logic pb_active_i,
    input logic pb_bcn_valid_i,
    input logic in_ring_open_i,
    input logic in_trigger_i,
    input logic in_accept_i,
    input logic in_fail_i,
    input logic in_bcn_i,
    input logic out_ring_open_i,
    input logic out_trigger_i,
    input logic out_accept_i,
    input logic out_fail_i,
    input logic out_bcn_i
);

  // ==========================================================================
  // Run states and the physics copy
  // ==========================================================================
  run_state_e state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= RUN_IDLE;
    else state_q <= run_state_i;
  end

  cp_run_idle_starting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RUN_IDLE && run_state_i == RUN_STARTING);
  cp_run_starting_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RUN_STARTING && run_state_i == RUN_RUNNING);
  cp_run_running_stopping :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RUN_RUNNING && run_state_i == RUN_STOPPING);
  cp_run_stopping_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RUN_STOPPING && run_state_i == RUN_IDLE);
  cp_copy_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_i && run_state_i == RUN_IDLE);
  cp_copy_starting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i && run_state_i == RUN_STARTING);

  // ==========================================================================
  // Timing port
  // ==========================================================================
  cp_accept_orbit_ecr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      xing_start_i && accept_i && orbit_i && ecr_i && run_state_i == RUN_RUNNING);

  // ==========================================================================
  // PSLVERR causes
  // ==========================================================================
  logic [REG_ADDR_W-1:0] word_addr;
  logic                  done;
  logic                  refused;
  logic                  in_window;
  logic                  out_window;
  logic                  read_only;
  logic                  physics;
  logic                  ranged;
  logic                  idle;
  logic [          31:0] written;

  assign word_addr = {paddr_i[REG_ADDR_W-1:2], 2'b00};
  assign done = psel_i && penable_i && pready_i;
  assign refused = done && pslverr_i && core_up_i;
  assign in_window = (word_addr >= IN_SPY_BASE) && (word_addr <= IN_SPY_END);
  assign out_window = (word_addr >= OUT_SPY_BASE) && (word_addr <= OUT_SPY_END);
  assign idle = (run_state_i == RUN_IDLE);

  always_comb begin
    for (int b = 0; b < 4; b++) written[8*b+:8] = pstrb_i[b] ? pwdata_i[8*b+:8] : 8'h00;
  end

  always_comb begin
    read_only = word_addr inside {ID_ADDR, STATUS_ADDR, BCN_ADDR, ORBIT_COUNT_ADDR,
                                  EVENT_COUNT_ADDR, STROBE_ERRORS_ADDR, ORBIT_ERRORS_ADDR,
                                  RO_STATUS_ADDR, RO_LOST_ADDR, RO_EVENTS_ADDR, SPY_STATUS_ADDR};
    if ((word_addr >= LANE_BASE) && (word_addr < LANE_BASE + LANE_STRIDE * NUM_LANES) &&
        ((word_addr - LANE_BASE) % LANE_STRIDE <= LANE_UNLOCKED_OFS)) begin
      read_only = 1'b1;
    end
    physics = word_addr inside {BCN_OFFSET_ADDR, ALIGN_LATENCY_ADDR, LANE_ENABLE0_ADDR,
                                LANE_ENABLE1_ADDR, LOCK_GOOD_ADDR, LOCK_BAD_ADDR,
                                BCN_ERR_LIMIT_ADDR, EG_SEED_THRESHOLD_ADDR,
                                EG_HAD_FRACTION_ADDR, EG_ISO_FRACTION_ADDR,
                                JET_SEED_THRESHOLD_ADDR, PU_THRESHOLD_ADDR, HT_THRESHOLD_ADDR,
                                L1_LATENCY_ADDR, READOUT_WINDOW_ADDR, TAU_SEED_THRESHOLD_ADDR,
                                TAU_ISO_FRACTION_ADDR};
    if ((word_addr >= CAL_BASE && word_addr < CAL_BASE + 8 * NUM_TOWERS) ||
        (word_addr >= TRIG_BASE && word_addr < TRIG_BASE + 8 * CORE_PHI)) begin
      physics = 1'b1;
    end
    ranged = word_addr inside {ORBIT_LENGTH_ADDR, STROBE_CONFIRM_ADDR, BCN_OFFSET_ADDR,
                               ALIGN_LATENCY_ADDR, LOCK_GOOD_ADDR, LOCK_BAD_ADDR,
                               BCN_ERR_LIMIT_ADDR, L1_LATENCY_ADDR, READOUT_WINDOW_ADDR};
  end

  // Reads fail only for an unlisted address, a spy conflict or a core reset
  cp_pslverr_unmapped :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && !pwrite_i && !in_window && !out_window);
  cp_pslverr_read_only :
  cover property (@(posedge pclk_i) disable iff (!presetn_i) refused && pwrite_i && read_only);
  cp_pslverr_physics_run :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && pwrite_i && physics && !idle);
  cp_pslverr_tau_run :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && pwrite_i && !idle &&
      word_addr inside {TAU_SEED_THRESHOLD_ADDR, TAU_ISO_FRACTION_ADDR});
  cp_pslverr_orbit_run :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && pwrite_i && !idle && word_addr inside {ORBIT_LENGTH_ADDR, STROBE_CONFIRM_ADDR});
  cp_pslverr_range :
  cover property (@(posedge pclk_i) disable iff (!presetn_i) refused && pwrite_i && ranged && idle);
  cp_pslverr_start :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && pwrite_i && word_addr == CONTROL_ADDR && written[CONTROL_START_BIT] && !idle);
  cp_pslverr_stop :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && pwrite_i && word_addr == CONTROL_ADDR && written[CONTROL_STOP_BIT] &&
      run_state_i != RUN_RUNNING);
  cp_pslverr_in_window :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && in_window && (in_armed_i || playback_i));
  cp_pslverr_out_window :
  cover property (@(posedge pclk_i) disable iff (!presetn_i) refused && out_window && out_armed_i);
  cp_pslverr_arm_in_playback :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && pwrite_i && word_addr == SPY_CONTROL_ADDR && written[SPY_IN_ARM_BIT] &&
      playback_i);
  cp_pslverr_playback_armed :
  cover property (@(posedge pclk_i) disable iff (!presetn_i)
      refused && pwrite_i && word_addr == PLAYBACK_ADDR && written[0] && in_armed_i);
  cp_pslverr_core_reset :
  cover property (@(posedge pclk_i) disable iff (!presetn_i) done && pslverr_i && !core_up_i);

  // ==========================================================================
  // Spy triggers and playback
  // ==========================================================================
  logic in_armed_q;
  logic out_armed_q;
  logic pb_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_armed_q  <= 1'b0;
      out_armed_q <= 1'b0;
      pb_active_q <= 1'b0;
    end else begin
      in_armed_q  <= in_armed_i;
      out_armed_q <= out_armed_i;
      pb_active_q <= pb_active_i;
    end
  end

  cp_spy_in_command :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_ring_open_i && in_trigger_i);
  cp_spy_in_accept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_ring_open_i && in_accept_i);
  cp_spy_in_lane_failure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_ring_open_i && in_fail_i);
  cp_spy_in_bcn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_ring_open_i && in_bcn_i);
  cp_spy_in_stopped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_armed_q && !in_armed_i);
  cp_spy_out_command :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_ring_open_i && out_trigger_i);
  cp_spy_out_accept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_ring_open_i && out_accept_i);
  cp_spy_out_lane_failure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_ring_open_i && out_fail_i);
  cp_spy_out_bcn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_ring_open_i && out_bcn_i);
  cp_spy_out_stopped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_armed_q && !out_armed_i);
  cp_playback_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pb_active_i && !pb_active_q);
  cp_playback_bcn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pb_active_i && pb_bcn_valid_i);
  cp_playback_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !pb_active_i && pb_active_q);

endmodule

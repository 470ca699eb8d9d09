// ============================================================================
// dbk_cov_data.sv : data-path and readout cover points
// ============================================================================

module dbk_cov_data
  import dbk_pkg::*;
  import dbk_link_pkg::*;
  import dbk_egamma_pkg::*;
  import dbk_jet_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input run_state_e run_state_i,

    // Lane receivers
    input logic         decide_i,
    input lane_status_e lane_status_i[NUM_LANES],
    input lane_state_e  lane_state_i [NUM_LANES],

    // Electron/photon finder
    input logic                                         eg_fire_i,
    input logic          [               GROUP_W-1:0]   eg_group_i,
    input eg_row_t       [           EG_WIN_ROWS-1:0]   eg_window_i,
    input logic          [                  ET_W-1:0]   eg_threshold_i,
    input logic                                         eg_seed_valid_i,
    input logic          [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] eg_seed_i,
    input logic                                         eg_valid_i,
    input eg_batch_t                                    eg_batch_i,

    // Jet finder
    input logic [FRAME_ROWS-1:WINDOW_LO][COL_HI:COL_LO][SEED_SUM_W-1:0] jet_frame_i,
    input logic                                                         jet_pick_valid_i,
    input logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                      jet_seed_i,
    input logic                                                         jet_cand_valid_i,
    input tile_pick_t [JET_BATCH-1:0]                                   jet_pick_i,

    // Energy sums
    input logic  rows_done_i,
    input logic  tower_sat_i,
    input logic  et_clamp_i,
    input logic  sums_valid_i,
    input sums_t sums_i,

    // Readout
    input logic                 lb_read_i,
    input logic [    SEQ_W-1:0] lb_row_i,
    input logic [          2:0] lb_left_i,
    input logic                 drop_i,
    input logic                 busy_i
);

  // ==========================================================================
  // Lane status of each crossing
  // ==========================================================================
  logic                 status_new_q;
  logic [NUM_LANES-1:0] crc_seen_q;
  logic [NUM_LANES-1:0] crc_lost_q;
  logic [NUM_LANES-1:0] state_locked_q;
  logic [          7:0] status_seen;
  logic                 crc_relock;

  always_comb begin
    status_seen = '0;
    crc_relock  = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      status_seen[lane_status_i[lane]] = 1'b1;
      if (crc_lost_q[lane] && (lane_state_i[lane] == LANE_LOCKED)) crc_relock = 1'b1;
    end
  end

  // A lane that drops lock after a CRC error in a run and locks again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_new_q   <= 1'b0;
      crc_seen_q     <= '0;
      crc_lost_q     <= '0;
      state_locked_q <= '0;
    end else begin
      status_new_q <= decide_i;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        state_locked_q[lane] <= (lane_state_i[lane] == LANE_LOCKED);
        if (lane_state_i[lane] == LANE_LOCKED && !state_locked_q[lane]) begin
          crc_seen_q[lane] <= 1'b0;
          crc_lost_q[lane] <= 1'b0;
        end else begin
          if (status_new_q && lane_status_i[lane] == STATUS_CRC && run_state_i == RUN_RUNNING) begin
            crc_seen_q[lane] <= 1'b1;
          end
          if (state_locked_q[lane] && lane_state_i[lane] != LANE_LOCKED && crc_seen_q[lane]) begin
            crc_lost_q[lane] <= 1'b1;
          end
        end
      end
    end
  end

  cp_lane_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_new_q && status_seen[STATUS_DISABLED]);
  cp_lane_unlocked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_new_q && status_seen[STATUS_UNLOCKED]);
  cp_lane_align :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_new_q && status_seen[STATUS_ALIGN]);
  cp_lane_bcn :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_new_q && status_seen[STATUS_BCN]);
  cp_lane_marker :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_new_q && status_seen[STATUS_MARKER]);
  cp_lane_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_new_q && status_seen[STATUS_CRC]);
  cp_lane_crc_relock :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      crc_relock && run_state_i == RUN_RUNNING);

  // ==========================================================================
  // Electron/photon finder
  // ==========================================================================
  localparam int EG_LAST_GROUP = EG_FIRST_GROUP + CORE_GROUPS - 1;
  localparam int EG_TOP_HALO = EG_REACH - 1;
  localparam int EG_BOTTOM_HALO = EG_REACH + ROWS_PER_GROUP;

  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] eg_tie_d;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] eg_tie_q;
  logic                                    eg_halo_max;
  logic                                    eg_sat;

  // Seed candidates with an equal EM neighbour later in raster order
  always_comb begin
    for (int s = 0; s < ROWS_PER_GROUP; s++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        logic [ET_W-1:0] center;
        center = eg_window_i[s+EG_REACH].column[c].em;
        eg_tie_d[s][c] = (center == eg_window_i[s+EG_REACH+1].column[c].em);
        if (c + 1 < CORE_PHI) begin
          eg_tie_d[s][c] |= (center == eg_window_i[s+EG_REACH].column[c+1].em);
          eg_tie_d[s][c] |= (center == eg_window_i[s+EG_REACH+1].column[c+1].em);
        end
        if (c > 0) begin
          eg_tie_d[s][c] |= (center == eg_window_i[s+EG_REACH+1].column[c-1].em);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    eg_tie_q <= eg_tie_d;
  end

  function automatic logic halo_maximum(input eg_row_t above, input eg_row_t halo,
                                        input eg_row_t below, input eg_row_t core,
                                        input logic [ET_W-1:0] threshold);
    logic found;
    found = 1'b0;
    for (int c = 0; c < CORE_PHI; c++) begin
      if (halo.column[c].beats_row && (halo.column[c].em > above.column[c].em_max3) &&
          (halo.column[c].em >= below.column[c].em_max3) && (halo.column[c].em >= threshold) &&
          (halo.column[c].em != '0) && (core.column[c].em >= threshold) &&
          (core.column[c].em != '0)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // A halo tower above threshold that beats its 3x3 neighbours, next to a core
  // tower that is also above threshold
  always_comb begin
    eg_halo_max = 1'b0;
    if (eg_fire_i && int'(eg_group_i) == EG_FIRST_GROUP) begin
      eg_halo_max = halo_maximum(eg_window_i[EG_TOP_HALO-1], eg_window_i[EG_TOP_HALO],
                                 eg_window_i[EG_TOP_HALO+1], eg_window_i[EG_TOP_HALO+1],
                                 eg_threshold_i);
    end
    if (eg_fire_i && int'(eg_group_i) == EG_LAST_GROUP) begin
      eg_halo_max |= halo_maximum(eg_window_i[EG_BOTTOM_HALO-1], eg_window_i[EG_BOTTOM_HALO],
                                  eg_window_i[EG_BOTTOM_HALO+1], eg_window_i[EG_BOTTOM_HALO-1],
                                  eg_threshold_i);
    end
  end

  always_comb begin
    eg_sat = 1'b0;
    for (int i = 0; i < EG_BATCH; i++) begin
      if (eg_batch_i[i].valid && eg_batch_i[i].sat) eg_sat = 1'b1;
    end
  end

  cp_eg_plateau :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      eg_seed_valid_i && ((eg_seed_i & eg_tie_q) != '0));
  cp_eg_halo_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eg_halo_max);
  cp_eg_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eg_valid_i && eg_sat);

  // ==========================================================================
  // Jet finder
  // ==========================================================================
  localparam int JET_SEED_LAG = 4;

  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] jet_tie_d;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] jet_tie_q[JET_SEED_LAG];
  logic                                    jet_sat;

  // 3x3 sums equal to the right or lower neighbour, aligned with the seed flags
  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        logic [SEED_SUM_W-1:0] center;
        center = jet_frame_i[SEED_ROW+i][HALO+c];
        jet_tie_d[i][c] = (center == jet_frame_i[SEED_ROW+i][HALO+c+1]) ||
            (center == jet_frame_i[SEED_ROW+i+1][HALO+c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    jet_tie_q[0] <= jet_tie_d;
    for (int d = 1; d < JET_SEED_LAG; d++) jet_tie_q[d] <= jet_tie_q[d-1];
  end

  always_comb begin
    jet_sat = 1'b0;
    for (int t = 0; t < JET_BATCH; t++) begin
      if (jet_pick_i[t].hit && jet_pick_i[t].sat) jet_sat = 1'b1;
    end
  end

  cp_jet_plateau :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      jet_pick_valid_i && ((jet_seed_i & jet_tie_q[JET_SEED_LAG-1]) != '0));
  cp_jet_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jet_cand_valid_i && jet_sat);

  // ==========================================================================
  // Energy sums
  // ==========================================================================
  // Flags raised by a saturated tower while the scalar sum is in range
  cp_sums_tower_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rows_done_i && tower_sat_i && !et_clamp_i);
  cp_sums_ht_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_i && sums_i.ht_sat);

  // ==========================================================================
  // Readout
  // ==========================================================================
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else busy_q <= busy_i;
  end

  cp_window_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      lb_read_i && (lb_row_i == '1) && (lb_left_i > 3'd1));
  cp_derand_full_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_i);
  cp_busy_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy_i && !busy_q);
  cp_busy_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !busy_i && busy_q);

endmodule

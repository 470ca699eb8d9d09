// ============================================================================
// dbk_jet.sv : jet finder with pile-up subtraction
// ============================================================================

module dbk_jet
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_jet_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row-group stream
    input logic                     rows_valid_i,
    input logic       [GROUP_W-1:0] rows_group_i,
    input logic                     rows_first_i,
    input logic                     rows_flush_i,
    input row_group_t               rows_i,

    // Pile-up terms of the seed rows
    input logic                                     pu_valid_i,
    input logic [ROWS_PER_GROUP-1:0][PU_TERM_W-1:0] pu_i,

    // Register bus
    input  logic     cfg_commit_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Candidate batches
    output logic                      jet_valid_o,
    output logic                      jet_first_o,
    output jet_cand_t [JET_BATCH-1:0] jet_cand_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // JET_SEED_THRESHOLD register
  // ==========================================================================
  localparam int THRESHOLD_W = SEED_SUM_W;
  localparam reg_field_t [0:0] REG_FIELDS = '{
      '{
          addr: JET_SEED_THRESHOLD_ADDR,
          width: REG_WIDTH_W'(THRESHOLD_W),
          sign: 1'b0,
          reset: REG_DATA_W'(JET_SEED_THRESHOLD_RESET)
      }
  };
  localparam reg_range_t [0:0] REG_RANGES = '{
      '{first: JET_SEED_THRESHOLD_ADDR, last: JET_SEED_THRESHOLD_ADDR + 20'h3F}
  };

  logic [THRESHOLD_W-1:0] threshold_active;

  dbk_param_regs #(
      .NUM_FIELDS      (1),
      .NUM_RANGES      (1),
      .FIELDS          (REG_FIELDS),
      .RANGES          (REG_RANGES),
      .VALUE_W         (THRESHOLD_W),
      .REGISTER_REQUEST(1'b0)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_commit_i(cfg_commit_i),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .active_o    (threshold_active)
  );

  // ==========================================================================
  // Tower totals and their delay taps
  // ==========================================================================
  total_group_t arriving;

  always_comb begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int c = 0; c < PHI; c++) begin
        arriving[r][c].total = TOTAL_W'(rows_i[r][c].em) + TOTAL_W'(rows_i[r][c].had);
        arriving[r][c].sat   = (rows_i[r][c].em == ET_SAT) || (rows_i[r][c].had == ET_SAT);
      end
    end
  end

  // The taps shift every cycle, because the stream sends the groups of a
  // crossing on consecutive cycles and every consumer reads a fixed tap.
  // The 7x7 window leaves the outer row and columns of the oldest tap unread.
  /* verilator lint_off UNUSEDSIGNAL */
  total_group_t [TOTAL_TAPS-1:0] totals_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          first_q;

  always_ff @(posedge clk_i) begin
    totals_q[0] <= arriving;
    for (int d = 1; d < TOTAL_TAPS; d++) begin
      totals_q[d] <= totals_q[d-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= rows_valid_i && rows_first_i;
    end
  end

  // ==========================================================================
  // Seed test
  // ==========================================================================
  total_row_t                                    above_row;
  logic       [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seeds;

  // Rows before group 0 read as zero.
  assign above_row = first_q ? '0 : totals_q[1][ROWS_PER_GROUP-1];

  dbk_jet_seed u_seed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .totals_i   (totals_q[0]),
      .above_i    (above_row),
      .below_i    (rows_i[0]),
      .threshold_i(threshold_active),
      .seed_o     (seeds)
  );

  // ==========================================================================
  // Window sums
  // ==========================================================================
  // The sums read older taps than the seed test, so that both reach the
  // tile select in the same cycle.
  total_row_t [WINDOW_HI:WINDOW_LO]                              sum_frame;
  logic       [ ROWS_PER_GROUP-1:0][CORE_PHI-1:0][JET_SUM_W-1:0] jet_sums;
  logic       [ ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                jet_sats;

  always_comb begin
    for (int f = WINDOW_LO; f <= WINDOW_HI; f++) begin
      sum_frame[f] = totals_q[SUM_TAP+FRAME_GROUPS-1-f/ROWS_PER_GROUP][f%ROWS_PER_GROUP];
    end
  end

  dbk_jet_sum u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .frame_i(sum_frame),
      .sum_o  (jet_sums),
      .sat_o  (jet_sats)
  );

  // ==========================================================================
  // Batch control
  // ==========================================================================
  batch_ctl_t ctl_in;
  batch_ctl_t [JET_STAGES-1:0] ctl_q;

  always_comb begin
    ctl_in          = '0;
    ctl_in.valid    = rows_valid_i && (rows_group_i >= GROUP_W'(FIRST_BATCH_GROUP));
    ctl_in.first    = rows_group_i == GROUP_W'(FIRST_BATCH_GROUP);
    ctl_in.tile_row = rows_group_i - GROUP_W'(FIRST_BATCH_GROUP);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < JET_STAGES; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_in;
      for (int s = 1; s < JET_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  // ==========================================================================
  // Tile select
  // ==========================================================================
  localparam int PICK_STAGE = SEED_STAGES - 1;

  tile_pick_t [JET_BATCH-1:0] pick_d;
  tile_pick_t [JET_BATCH-1:0] pick_q;

  // At most one seed per tile, so the select is a one-hot AND-OR.
  always_comb begin
    for (int t = 0; t < JET_BATCH; t++) begin
      pick_d[t] = '0;
      for (int i = 0; i < JET_TILE; i++) begin
        for (int x = 0; x < JET_TILE; x++) begin
          if (seeds[i][JET_TILE*t+x]) begin
            pick_d[t].hit = 1'b1;
            pick_d[t].sat = pick_d[t].sat | jet_sats[i][JET_TILE*t+x];
            pick_d[t].row = pick_d[t].row | TILE_W'(i);
            pick_d[t].col = pick_d[t].col | TILE_W'(x);
            pick_d[t].sum = pick_d[t].sum | jet_sums[i][JET_TILE*t+x];
          end
        end
        if (|seeds[i][JET_TILE*t+:JET_TILE]) begin
          pick_d[t].pu = pick_d[t].pu | pu_i[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pick_q <= pick_d;
  end

  // ==========================================================================
  // Subtraction and field substitution
  // ==========================================================================
  localparam int OUT_STAGE = JET_STAGES - 1;

  logic      [OBJ_ETA_W-1:0] row_base;
  jet_cand_t [JET_BATCH-1:0] cand_d;
  jet_cand_t [JET_BATCH-1:0] cand_q;

  assign row_base = OBJ_ETA_W'(JET_TILE * ctl_q[PICK_STAGE+1].tile_row);

  always_comb begin
    for (int t = 0; t < JET_BATCH; t++) begin
      logic signed [   DIFF_W-1:0] diff;
      logic        [JET_SUM_W-1:0] energy;
      logic                        over;

      diff = signed'(DIFF_W'(pick_q[t].sum)) - signed'(DIFF_W'(pick_q[t].pu));
      energy = (diff < 0) ? '0 : JET_SUM_W'(diff);
      over = energy > JET_SUM_W'(OBJ_ET_MAX);

      cand_d[t] = '0;
      cand_d[t].et_sub = energy;
      cand_d[t].obj.valid = 1'b1;
      cand_d[t].obj.sat = pick_q[t].sat || over;
      cand_d[t].obj.et = (pick_q[t].sat || over) ? OBJ_ET_MAX : energy[OBJ_ET_W-1:0];
      cand_d[t].obj.eta = row_base + OBJ_ETA_W'(pick_q[t].row);
      cand_d[t].obj.phi = OBJ_PHI_W'(JET_TILE * t) + OBJ_PHI_W'(pick_q[t].col);
      if (!(ctl_q[PICK_STAGE+1].valid && pick_q[t].hit)) begin
        cand_d[t] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_q <= cand_d;
  end

  assign jet_valid_o = ctl_q[OUT_STAGE].valid;
  assign jet_first_o = ctl_q[OUT_STAGE].valid && ctl_q[OUT_STAGE].first;
  assign jet_cand_o  = cand_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [GROUP_W-1:0] next_group;

  assign next_group = rows_group_i + 1'b1;

  `DBK_ASSERT(first_is_group_zero_a, rows_valid_i && rows_first_i |-> rows_group_i == '0, clk_i,
              rst_ni)
  `DBK_ASSERT(group_zero_is_first_a, rows_valid_i && rows_group_i == '0 |-> rows_first_i, clk_i,
              rst_ni)
  `DBK_ASSERT(flush_is_last_zero_group_a,
              rows_valid_i && rows_flush_i |-> rows_group_i == GROUP_W'(NUM_GROUPS) && rows_i == '0,
              clk_i, rst_ni)
  `DBK_ASSERT(last_group_is_flush_a,
              rows_valid_i && rows_group_i == GROUP_W'(NUM_GROUPS) |-> rows_flush_i, clk_i, rst_ni)
  `DBK_ASSERT(groups_back_to_back_a,
              rows_valid_i && !rows_flush_i |=> rows_valid_i && rows_group_i == $past(next_group),
              clk_i, rst_ni)
  `DBK_ASSERT(pu_aligned_a, ctl_q[PICK_STAGE].valid |-> pu_valid_i, clk_i, rst_ni)
  `DBK_ASSERT(reg_rsp_after_req_a, reg_rsp_o.ready |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(jet_valid_known_a, jet_valid_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic tile_seeds_onehot;

  always_comb begin
    tile_seeds_onehot = 1'b1;
    for (int t = 0; t < JET_BATCH; t++) begin
      logic [JET_TILE*JET_TILE-1:0] tile_seeds;
      for (int i = 0; i < JET_TILE; i++) begin
        tile_seeds[JET_TILE*i+:JET_TILE] = seeds[i][JET_TILE*t+:JET_TILE];
      end
      tile_seeds_onehot &= $onehot0(tile_seeds);
    end
  end

  `DBK_ASSERT(one_seed_per_tile_a, ctl_q[PICK_STAGE].valid |-> tile_seeds_onehot, clk_i, rst_ni)
`endif

endmodule

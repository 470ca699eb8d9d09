// ============================================================================
// dbk_egamma.sv : electron/photon finder over the row-group stream
// ============================================================================

module dbk_egamma
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_egamma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row-group stream
    input logic                     rows_valid_i,
    input logic       [GROUP_W-1:0] rows_group_i,
    input logic                     rows_first_i,
    input logic                     rows_flush_i,
    input row_group_t               rows_i,

    // Register bus
    input  logic     cfg_commit_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Tile candidates
    output logic      eg_valid_o,
    output logic      eg_first_o,
    output eg_batch_t eg_batch_o
);

  `include "dbk_assert.svh"

  localparam int SEEDS_PER_ROW = CORE_PHI;
  localparam int QUAD_ROWS = ROWS_PER_GROUP + 1;
  localparam int BATCH_W = $clog2(CORE_GROUPS + 1);
  localparam int LAST_GROUP = EG_FIRST_GROUP + CORE_GROUPS - 1;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  localparam addr_t REG_RANGE_END = EG_SEED_THRESHOLD_ADDR + 20'h3F;
  localparam reg_field_t [2:0] REG_FIELDS = '{
      '{
          addr: EG_SEED_THRESHOLD_ADDR,
          width: REG_WIDTH_W'(ET_W),
          sign: 1'b0,
          reset: REG_DATA_W'(EG_SEED_THRESHOLD_RESET)
      },
      '{
          addr: EG_HAD_FRACTION_ADDR,
          width: REG_WIDTH_W'(EG_FRAC_W),
          sign: 1'b0,
          reset: REG_DATA_W'(EG_HAD_FRACTION_RESET)
      },
      '{
          addr: EG_ISO_FRACTION_ADDR,
          width: REG_WIDTH_W'(EG_FRAC_W),
          sign: 1'b0,
          reset: REG_DATA_W'(EG_ISO_FRACTION_RESET)
      }
  };
  localparam reg_range_t [0:0] REG_RANGES = '{
      '{first: EG_SEED_THRESHOLD_ADDR, last: REG_RANGE_END}
  };

  eg_cfg_t active_cfg;

  dbk_param_regs #(
      .NUM_FIELDS      (3),
      .NUM_RANGES      (1),
      .FIELDS          (REG_FIELDS),
      .RANGES          (REG_RANGES),
      .VALUE_W         ($bits(eg_cfg_t)),
      .REGISTER_REQUEST(1'b0)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_commit_i(cfg_commit_i),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .active_o    (active_cfg)
  );

  // ==========================================================================
  // Stage 1: row quantities and line buffer
  // ==========================================================================
  function automatic eg_row_t row_quantities(input tower_row_t row);
    eg_row_t result;
    logic [TOTAL_W-1:0] total[PHI];

    for (int a = 0; a < PHI; a++) begin
      total[a] = TOTAL_W'(row[a].em) + TOTAL_W'(row[a].had);
    end

    for (int c = 0; c < SEEDS_PER_ROW; c++) begin
      int a;
      logic [ET_W-1:0] left;
      logic [ET_W-1:0] mid;
      logic [ET_W-1:0] right;
      a = c + HALO;
      left = row[a-1].em;
      mid = row[a].em;
      right = row[a+1].em;

      result.column[c].em = mid;
      result.column[c].beats_row = (mid > left) && (mid >= right);
      result.column[c].em_max3   = (left > mid) ? ((left > right) ? left : right)
                                                : ((mid > right) ? mid : right);
      result.column[c].had3      = EG_HAD3_W'(row[a-1].had) + EG_HAD3_W'(row[a].had) +
                                   EG_HAD3_W'(row[a+1].had);
      result.column[c].tot5      = EG_TOT5_W'(total[a-2]) + EG_TOT5_W'(total[a-1]) +
                                   EG_TOT5_W'(total[a]) + EG_TOT5_W'(total[a+1]) +
                                   EG_TOT5_W'(total[a+2]);
      result.column[c].outer = EG_OUTER_W'(total[a-2]) + EG_OUTER_W'(total[a+2]);
      result.column[c].sat3 = (left == ET_SAT) || (mid == ET_SAT) || (right == ET_SAT);
    end

    for (int p = 0; p <= SEEDS_PER_ROW; p++) begin
      result.pair[p] = EG_PAIR_W'(row[HALO-1+p].em) + EG_PAIR_W'(row[HALO+p].em);
    end

    return result;
  endfunction

  eg_row_t [ROWS_PER_GROUP-1:0] current_q;
  eg_row_t [ROWS_PER_GROUP-1:0] previous_q;
  eg_row_t [      EG_REACH-1:0] oldest_q;
  logic                         current_valid_q;
  logic                         current_flush_q;
  logic    [       GROUP_W-1:0] current_group_q;
  logic                         started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_flush_q <= 1'b0;
      current_group_q <= '0;
      started_q       <= 1'b0;
    end else begin
      current_valid_q <= rows_valid_i;
      current_flush_q <= rows_flush_i;
      current_group_q <= rows_group_i;
      if (rows_valid_i && rows_first_i) begin
        started_q <= 1'b1;
      end
    end
  end

  // The halo is wider than the 5x5 reach, so rows of the previous crossing
  // and the flush group never enter a core window and need no clearing.
  always_ff @(posedge clk_i) begin
    if (rows_valid_i) begin
      for (int r = 0; r < ROWS_PER_GROUP; r++) begin
        current_q[r] <= row_quantities(rows_i[r]);
      end
    end
    if (current_valid_q) begin
      previous_q <= current_q;
      oldest_q   <= previous_q[ROWS_PER_GROUP-1-:EG_REACH];
    end
  end

  // ==========================================================================
  // Stage 2: vertical sums and local maximum
  // ==========================================================================
  eg_row_t [EG_WIN_ROWS-1:0] window;
  logic fire;
  logic [BATCH_W-1:0] fire_batch;

  assign window = {current_q[EG_REACH-1:0], previous_q, oldest_q};
  assign fire = current_valid_q && !current_flush_q &&
      (int'(current_group_q) >= EG_FIRST_GROUP) && (int'(current_group_q) <= LAST_GROUP);
  assign fire_batch = BATCH_W'(current_group_q - GROUP_W'(EG_FIRST_GROUP));

  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] win_seed_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] win_sat_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_HAD9_W-1:0] win_had_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_RING_W-1:0] win_ring_q;
  logic [QUAD_ROWS-1:0][SEEDS_PER_ROW:0][EG_CLUSTER_W-1:0] win_quad_q;
  logic win_valid_q;
  logic [BATCH_W-1:0] win_batch_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ROWS_PER_GROUP; s++) begin
      for (int c = 0; c < SEEDS_PER_ROW; c++) begin
        win_seed_q[s][c] <= window[s+EG_REACH].column[c].beats_row &&
            (window[s+EG_REACH].column[c].em > window[s+EG_REACH-1].column[c].em_max3) &&
            (window[s+EG_REACH].column[c].em >= window[s+EG_REACH+1].column[c].em_max3) &&
            (window[s+EG_REACH].column[c].em >= active_cfg.seed_threshold) &&
            (window[s+EG_REACH].column[c].em != '0);
        win_sat_q[s][c] <= window[s+EG_REACH-1].column[c].sat3 ||
            window[s+EG_REACH].column[c].sat3 || window[s+EG_REACH+1].column[c].sat3;
        win_had_q[s][c] <= EG_HAD9_W'(window[s+EG_REACH-1].column[c].had3) +
            EG_HAD9_W'(window[s+EG_REACH].column[c].had3) +
            EG_HAD9_W'(window[s+EG_REACH+1].column[c].had3);
        win_ring_q[s][c] <= EG_RING_W'(window[s].column[c].tot5) +
            EG_RING_W'(window[s+2*EG_REACH].column[c].tot5) +
            EG_RING_W'(window[s+EG_REACH-1].column[c].outer) +
            EG_RING_W'(window[s+EG_REACH].column[c].outer) +
            EG_RING_W'(window[s+EG_REACH+1].column[c].outer);
      end
    end
    for (int p = 0; p < QUAD_ROWS; p++) begin
      for (int q = 0; q <= SEEDS_PER_ROW; q++) begin
        win_quad_q[p][q] <= EG_CLUSTER_W'(window[p+EG_REACH-1].pair[q]) +
            EG_CLUSTER_W'(window[p+EG_REACH].pair[q]);
      end
    end
    win_batch_q <= fire_batch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= fire;
    end
  end

  // ==========================================================================
  // Stage 3: cluster energy
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] clu_seed_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] clu_sat_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_HAD9_W-1:0] clu_had_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_RING_W-1:0] clu_ring_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_CLUSTER_W-1:0] clu_energy_q;
  logic clu_valid_q;
  logic [BATCH_W-1:0] clu_batch_q;

  function automatic logic [EG_CLUSTER_W-1:0] max2(input logic [EG_CLUSTER_W-1:0] a,
                                                   input logic [EG_CLUSTER_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ROWS_PER_GROUP; s++) begin
      for (int c = 0; c < SEEDS_PER_ROW; c++) begin
        clu_energy_q[s][c] <= max2(
            max2(
                win_quad_q[s][c], win_quad_q[s][c+1]
            ),
            max2(
                win_quad_q[s+1][c], win_quad_q[s+1][c+1])
        );
      end
    end
    clu_seed_q  <= win_seed_q;
    clu_sat_q   <= win_sat_q;
    clu_had_q   <= win_had_q;
    clu_ring_q  <= win_ring_q;
    clu_batch_q <= win_batch_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clu_valid_q <= 1'b0;
    end else begin
      clu_valid_q <= win_valid_q;
    end
  end

  // ==========================================================================
  // Stage 4: fraction products
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] prod_seed_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] prod_sat_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_HAD9_W-1:0] prod_had_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_RING_W-1:0] prod_ring_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_CLUSTER_W-1:0] prod_energy_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_PROD_W-1:0] prod_had_limit_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_PROD_W-1:0] prod_iso_limit_q;
  logic prod_valid_q;
  logic [BATCH_W-1:0] prod_batch_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ROWS_PER_GROUP; s++) begin
      for (int c = 0; c < SEEDS_PER_ROW; c++) begin
        prod_had_limit_q[s][c] <= EG_PROD_W'(active_cfg.had_fraction) *
            EG_PROD_W'(clu_energy_q[s][c]);
        prod_iso_limit_q[s][c] <= EG_PROD_W'(active_cfg.iso_fraction) *
            EG_PROD_W'(clu_energy_q[s][c]);
      end
    end
    prod_seed_q   <= clu_seed_q;
    prod_sat_q    <= clu_sat_q;
    prod_had_q    <= clu_had_q;
    prod_ring_q   <= clu_ring_q;
    prod_energy_q <= clu_energy_q;
    prod_batch_q  <= clu_batch_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= clu_valid_q;
    end
  end

  // ==========================================================================
  // Stage 5: hadronic veto and isolation
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] cut_seed_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] cut_keep;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] cut_iso_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] cut_sat_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0] cut_veto_q;
  logic [ROWS_PER_GROUP-1:0][SEEDS_PER_ROW-1:0][EG_CLUSTER_W-1:0] cut_energy_q;
  logic cut_valid_q;
  logic [BATCH_W-1:0] cut_batch_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ROWS_PER_GROUP; s++) begin
      for (int c = 0; c < SEEDS_PER_ROW; c++) begin
        cut_veto_q[s][c] <= (EG_CMP_W'(prod_had_q[s][c]) << EG_FRAC_SHIFT) >
            EG_CMP_W'(prod_had_limit_q[s][c]);
        cut_iso_q[s][c] <= (EG_CMP_W'(prod_ring_q[s][c]) << EG_FRAC_SHIFT) <=
            EG_CMP_W'(prod_iso_limit_q[s][c]);
      end
    end
    cut_seed_q   <= prod_seed_q;
    cut_sat_q    <= prod_sat_q;
    cut_energy_q <= prod_energy_q;
    cut_batch_q  <= prod_batch_q;
  end

  assign cut_keep = cut_seed_q & ~cut_veto_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
    end else begin
      cut_valid_q <= prod_valid_q;
    end
  end

  // ==========================================================================
  // Stage 6: tile candidates
  // ==========================================================================
  eg_batch_t batch_d;
  eg_batch_t batch_q;
  logic batch_valid_q;
  logic batch_first_q;

  always_comb begin
    batch_d = '0;
    for (int t = 0; t < EG_TILE_ROWS; t++) begin
      for (int k = 0; k < EG_TILES_PER_ROW; k++) begin
        for (int ds = 0; ds < EG_TILE; ds++) begin
          for (int dc = 0; dc < EG_TILE; dc++) begin
            int   s;
            int   c;
            obj_t candidate;
            s = EG_TILE * t + ds;
            c = EG_TILE * k + dc;
            candidate = '0;
            candidate.valid = 1'b1;
            candidate.iso = cut_iso_q[s][c];
            candidate.sat = cut_sat_q[s][c];
            candidate.eta = OBJ_ETA_W'(int'(cut_batch_q) * ROWS_PER_GROUP + s);
            candidate.phi = OBJ_PHI_W'(c);
            candidate.et = cut_sat_q[s][c] ? OBJ_ET_MAX : OBJ_ET_W'(cut_energy_q[s][c]);
            batch_d[t*EG_TILES_PER_ROW+k] = batch_d[t*EG_TILES_PER_ROW+k] |
                (cut_keep[s][c] ? candidate : '0);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    batch_q <= batch_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_valid_q <= 1'b0;
      batch_first_q <= 1'b0;
    end else begin
      batch_valid_q <= cut_valid_q;
      batch_first_q <= cut_valid_q && (cut_batch_q == '0);
    end
  end

  assign eg_valid_o = batch_valid_q;
  assign eg_first_o = batch_first_q;
  assign eg_batch_o = batch_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [EG_TILE_ROWS-1:0][EG_TILES_PER_ROW-1:0] tile_multiple;

  always_comb begin
    for (int t = 0; t < EG_TILE_ROWS; t++) begin
      for (int k = 0; k < EG_TILES_PER_ROW; k++) begin
        int seeds;
        seeds = 0;
        for (int ds = 0; ds < EG_TILE; ds++) begin
          for (int dc = 0; dc < EG_TILE; dc++) begin
            seeds += int'(cut_seed_q[EG_TILE*t+ds][EG_TILE*k+dc]);
          end
        end
        tile_multiple[t][k] = seeds > 1;
      end
    end
  end

  `DBK_ASSERT(one_seed_per_tile_a, cut_valid_q |-> (tile_multiple == '0), clk_i, rst_ni)
  `DBK_ASSERT(first_is_group_zero_a, (rows_valid_i && rows_first_i) |-> (rows_group_i == '0),
              clk_i, rst_ni)
  `DBK_ASSERT(stream_starts_at_first_a, rows_valid_i |-> (rows_first_i || started_q), clk_i, rst_ni)
  `DBK_ASSERT(flush_not_first_a, rows_valid_i |-> !(rows_first_i && rows_flush_i), clk_i, rst_ni)
  `DBK_ASSERT(reg_rsp_after_req_a, reg_rsp_o.ready |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(eg_valid_known_a, eg_valid_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(eg_batch_known_a, eg_valid_o ? eg_batch_o : '0, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(reg_rsp_known_a, reg_rsp_o, clk_i, rst_ni)
  `DBK_COVER(had_veto_c, cut_valid_q && ((cut_seed_q & cut_veto_q) != '0), clk_i, rst_ni)
  `DBK_COVER(isolated_c, cut_valid_q && ((cut_keep & cut_iso_q) != '0), clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_egamma_cut.sv : e/gamma hadronic veto, isolation and candidates
// ============================================================================

module dbk_egamma_cut
  import dbk_pkg::*;
  import dbk_egamma_pkg::*;
#(
    parameter eg_layer_e LAYER = EG_LAYER_EM
) (
    input logic clk_i,
    input logic rst_ni,

    // One seed per tile
    input eg_ctl_t                                 ctl_i,
    input eg_types#(LAYER)::tile_t [ EG_BATCH-1:0] tile_i,
    input logic                    [EG_FRAC_W-1:0] had_fraction_i,
    input logic                    [EG_FRAC_W-1:0] iso_fraction_i,

    // Tile candidates
    output logic      eg_valid_o,
    output logic      eg_first_o,
    output logic      eg_last_o,
    output eg_batch_t eg_batch_o
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam bit EM        = (LAYER == EG_LAYER_EM);
  localparam int CLUSTER_W = eg_types#(LAYER)::CLUSTER_W;
  localparam int PROD_W    = CLUSTER_W + EG_FRAC_W;
  // verilog_format: on

  // Control entry that runs beside the cut registers
  localparam int CUT_STAGE = EG_CUT_STAGES - 2;

  // ==========================================================================
  // Batch control
  // ==========================================================================
  eg_ctl_t [EG_CUT_STAGES-1:0] ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q[0] <= ctl_i;
      for (int g = 1; g < EG_CUT_STAGES; g++) begin
        ctl_q[g] <= ctl_q[g-1];
      end
    end
  end

  // ==========================================================================
  // Fraction products
  // ==========================================================================
  eg_types #(LAYER)::tile_t [EG_BATCH-1:0]             prod_tile_q;
  logic                     [EG_BATCH-1:0][PROD_W-1:0] prod_had_limit_q;
  logic                     [EG_BATCH-1:0][PROD_W-1:0] prod_iso_limit_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < EG_BATCH; t++) begin
      if (EM) begin
        prod_had_limit_q[t] <= PROD_W'(had_fraction_i) * PROD_W'(tile_i[t].energy);
      end else begin
        prod_had_limit_q[t] <= '0;
      end
      prod_iso_limit_q[t] <= PROD_W'(iso_fraction_i) * PROD_W'(tile_i[t].energy);
    end
    prod_tile_q <= tile_i;
  end

  // ==========================================================================
  // Hadronic veto and isolation
  // ==========================================================================
  logic [EG_BATCH-1:0]                    cut_seed_q;
  logic [EG_BATCH-1:0]                    cut_veto_q;
  logic [EG_BATCH-1:0]                    cut_iso_q;
  logic [EG_BATCH-1:0]                    cut_sat_q;
  logic [EG_BATCH-1:0][EG_TILE_POS_W-1:0] cut_row_q;
  logic [EG_BATCH-1:0][EG_TILE_POS_W-1:0] cut_col_q;
  logic [EG_BATCH-1:0][    CLUSTER_W-1:0] cut_energy_q;
  logic [EG_BATCH-1:0]                    cut_keep;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < EG_BATCH; t++) begin
      if (EM) begin
        cut_veto_q[t] <= (EG_CMP_W'(prod_tile_q[t].had) << EG_FRAC_SHIFT) >
            EG_CMP_W'(prod_had_limit_q[t]);
      end else begin
        cut_veto_q[t] <= 1'b0;
      end
      cut_iso_q[t] <= (EG_CMP_W'(prod_tile_q[t].ring) << EG_FRAC_SHIFT) <=
          EG_CMP_W'(prod_iso_limit_q[t]);
      cut_seed_q[t] <= prod_tile_q[t].seed;
      cut_sat_q[t] <= prod_tile_q[t].sat;
      cut_row_q[t] <= prod_tile_q[t].row;
      cut_col_q[t] <= prod_tile_q[t].col;
      cut_energy_q[t] <= prod_tile_q[t].energy;
    end
  end

  assign cut_keep = cut_seed_q & ~cut_veto_q;

  // ==========================================================================
  // Tile candidates
  // ==========================================================================
  eg_batch_t batch_d;
  eg_batch_t batch_q;
  logic      first_q;
  logic      last_q;

  always_comb begin
    for (int t = 0; t < EG_TILE_ROWS; t++) begin
      for (int k = 0; k < EG_TILES_PER_ROW; k++) begin
        int   i;
        obj_t candidate;
        i = t * EG_TILES_PER_ROW + k;
        candidate = '0;
        candidate.valid = 1'b1;
        candidate.iso = cut_iso_q[i];
        candidate.sat = cut_sat_q[i];
        candidate.eta = OBJ_ETA_W'(int'(ctl_q[CUT_STAGE].batch) * ROWS_PER_GROUP + EG_TILE * t +
                                   int'(cut_row_q[i]));
        candidate.phi = OBJ_PHI_W'(EG_TILE * k + int'(cut_col_q[i]));
        candidate.et = cut_sat_q[i] ? OBJ_ET_MAX : OBJ_ET_W'(cut_energy_q[i]);
        batch_d[i] = cut_keep[i] ? candidate : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    batch_q <= batch_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      last_q  <= 1'b0;
    end else begin
      first_q <= ctl_q[CUT_STAGE].valid && (ctl_q[CUT_STAGE].batch == '0);
      last_q  <= ctl_q[CUT_STAGE].valid && (ctl_q[CUT_STAGE].batch == EG_BATCH_W'(CORE_GROUPS - 1));
    end
  end

  assign eg_valid_o = ctl_q[EG_CUT_STAGES-1].valid;
  assign eg_first_o = first_q;
  assign eg_last_o  = last_q;
  assign eg_batch_o = batch_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT_KNOWN(eg_valid_known_a, eg_valid_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(eg_batch_known_a, eg_valid_o ? eg_batch_o : '0, clk_i, rst_ni)
  `DBK_COVER(had_veto_c, ctl_q[CUT_STAGE].valid && ((cut_seed_q & cut_veto_q) != '0), clk_i, rst_ni)
  `DBK_COVER(isolated_c, ctl_q[CUT_STAGE].valid && ((cut_keep & cut_iso_q) != '0), clk_i, rst_ni)

endmodule

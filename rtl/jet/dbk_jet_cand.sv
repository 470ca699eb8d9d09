// ============================================================================
// dbk_jet_cand.sv : pile-up subtraction and jet candidate batch
// ============================================================================

module dbk_jet_cand
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       pick_valid_i,
    input  logic       [  GROUP_W-1:0] pick_row_i,
    input  tile_pick_t [JET_BATCH-1:0] pick_i,
    input  logic                       out_valid_i,
    input  logic                       out_first_i,
    output logic                       jet_valid_o,
    output logic                       jet_first_o,
    output jet_cand_t  [JET_BATCH-1:0] jet_cand_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Subtraction and field substitution
  // ==========================================================================
  logic      [OBJ_ETA_W-1:0] row_base;
  jet_cand_t [JET_BATCH-1:0] cand_d;
  jet_cand_t [JET_BATCH-1:0] cand_q;

  assign row_base = OBJ_ETA_W'(JET_TILE * pick_row_i);

  always_comb begin
    for (int t = 0; t < JET_BATCH; t++) begin
      logic signed [   DIFF_W-1:0] diff;
      logic        [JET_SUM_W-1:0] energy;
      logic                        over;

      diff = signed'(DIFF_W'(pick_i[t].sum)) - signed'(DIFF_W'(pick_i[t].pu));
      energy = (diff < 0) ? '0 : JET_SUM_W'(diff);
      over = energy > JET_SUM_W'(OBJ_ET_MAX);

      cand_d[t] = '0;
      cand_d[t].et_sub = energy;
      cand_d[t].obj.valid = 1'b1;
      cand_d[t].obj.sat = pick_i[t].sat || over;
      cand_d[t].obj.et = (pick_i[t].sat || over) ? OBJ_ET_MAX : energy[OBJ_ET_W-1:0];
      cand_d[t].obj.eta = row_base + OBJ_ETA_W'(pick_i[t].row);
      cand_d[t].obj.phi = OBJ_PHI_W'(JET_TILE * t) + OBJ_PHI_W'(pick_i[t].col);
      if (!(pick_valid_i && pick_i[t].hit)) begin
        cand_d[t] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_q <= cand_d;
  end

  assign jet_valid_o = out_valid_i;
  assign jet_first_o = out_valid_i && out_first_i;
  assign jet_cand_o  = cand_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Picks of the batch now at the output
  tile_pick_t [JET_BATCH-1:0] pick_q;

  always_ff @(posedge clk_i) begin
    pick_q <= pick_i;
  end

  // Tile row expected from the first-batch marker
  logic [GROUP_W-1:0] batch_row;
  logic [GROUP_W-1:0] next_row_q;
  logic               marker_seen_q;

  assign batch_row = jet_first_o ? '0 : next_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_row_q    <= '0;
      marker_seen_q <= 1'b0;
    end else if (jet_valid_o) begin
      next_row_q    <= batch_row + 1'b1;
      marker_seen_q <= marker_seen_q || jet_first_o;
    end
  end

  // Hit, subtraction and tile row per candidate
  logic [JET_BATCH-1:0] cand_valid;
  logic [JET_BATCH-1:0] hit_lost;
  logic [JET_BATCH-1:0] subtraction_wrong;
  logic [JET_BATCH-1:0] row_wrong;

  always_comb begin
    for (int t = 0; t < JET_BATCH; t++) begin
      int unsigned remaining;
      int unsigned pile_up;
      int unsigned sum;

      remaining = int'(jet_cand_o[t].et_sub);
      pile_up = int'(pick_q[t].pu);
      sum = int'(pick_q[t].sum);
      cand_valid[t] = jet_cand_o[t].obj.valid;
      hit_lost[t] = cand_valid[t] != pick_q[t].hit;
      subtraction_wrong[t] = (remaining == 0) ? sum > pile_up : remaining + pile_up != sum;
      row_wrong[t] = (jet_cand_o[t].obj.eta >> TILE_W) != OBJ_ETA_W'(batch_row);
    end
  end
`endif

  `DBK_ASSERT(empty_outside_batch_a, !jet_valid_o |-> jet_cand_o == '0, clk_i, rst_ni)
  `DBK_ASSERT(hit_kept_a, jet_valid_o |-> hit_lost == '0, clk_i, rst_ni)
  `DBK_ASSERT(pile_up_subtracted_a, (subtraction_wrong & cand_valid) == '0, clk_i, rst_ni)
  `DBK_ASSERT(batch_row_order_a,
              jet_valid_o && (marker_seen_q || jet_first_o) |-> (row_wrong & cand_valid) == '0,
              clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(jet_valid_known_a, jet_valid_o, clk_i, rst_ni)

endmodule

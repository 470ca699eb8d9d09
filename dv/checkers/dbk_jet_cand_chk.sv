// ============================================================================
// dbk_jet_cand_chk.sv : jet candidates against their picks
// ============================================================================

module dbk_jet_cand_chk
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input tile_pick_t [JET_BATCH-1:0] pick_i,
    input logic                       jet_valid_i,
    input logic                       jet_first_i,
    input jet_cand_t  [JET_BATCH-1:0] jet_cand_i
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Picks of the batch at the output
  // ==========================================================================
  tile_pick_t [JET_BATCH-1:0] pick_q;

  always_ff @(posedge clk_i) begin
    pick_q <= pick_i;
  end

  // ==========================================================================
  // Tile row from the first-batch marker
  // ==========================================================================
  logic [GROUP_W-1:0] batch_row;
  logic [GROUP_W-1:0] next_row_q;
  logic               marker_seen_q;

  assign batch_row = jet_first_i ? '0 : next_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_row_q    <= '0;
      marker_seen_q <= 1'b0;
    end else if (jet_valid_i) begin
      next_row_q    <= batch_row + 1'b1;
      marker_seen_q <= marker_seen_q || jet_first_i;
    end
  end

  // ==========================================================================
  // Hit, subtraction and tile row per candidate
  // ==========================================================================
  logic [JET_BATCH-1:0] cand_valid;
  logic [JET_BATCH-1:0] hit_lost;
  logic [JET_BATCH-1:0] subtraction_wrong;
  logic [JET_BATCH-1:0] row_wrong;

  always_comb begin
    for (int t = 0; t < JET_BATCH; t++) begin
      int unsigned remaining;
      int unsigned pile_up;
      int unsigned sum;

      remaining = int'(jet_cand_i[t].et_sub);
      pile_up = int'(pick_q[t].pu);
      sum = int'(pick_q[t].sum);
      cand_valid[t] = jet_cand_i[t].obj.valid;
      hit_lost[t] = cand_valid[t] != pick_q[t].hit;
      subtraction_wrong[t] = (remaining == 0) ? sum > pile_up : remaining + pile_up != sum;
      row_wrong[t] = (jet_cand_i[t].obj.eta >> TILE_W) != OBJ_ETA_W'(batch_row);
    end
  end

  `DBK_ASSERT(hit_kept_a, jet_valid_i |-> hit_lost == '0, clk_i, rst_ni)
  `DBK_ASSERT(pile_up_subtracted_a, (subtraction_wrong & cand_valid) == '0, clk_i, rst_ni)
  `DBK_ASSERT(batch_row_order_a,
              jet_valid_i && (marker_seen_q || jet_first_i) |-> (row_wrong & cand_valid) == '0,
              clk_i, rst_ni)

endmodule

bind dbk_jet_cand dbk_jet_cand_chk u_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pick_i     (pick_i),
    .jet_valid_i(jet_valid_o),
    .jet_first_i(jet_first_o),
    .jet_cand_i (jet_cand_o)
);

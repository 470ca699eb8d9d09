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
  `DBK_ASSERT(cand_follows_pick_a, out_valid_i == $past(pick_valid_i), clk_i, rst_ni)
  `DBK_ASSERT(empty_outside_batch_a, !jet_valid_o |-> jet_cand_o == '0, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(jet_valid_known_a, jet_valid_o, clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_egamma_sums.sv : e/gamma 2x2, hadronic and ring sums
// ============================================================================

module dbk_egamma_sums
  import dbk_pkg::*;
  import dbk_egamma_pkg::*;
#(
    parameter eg_layer_e LAYER = EG_LAYER_EM
) (
    input logic clk_i,
    input logic rst_ni,

    // Window of one core group
    input logic                                     valid_i,
    input eg_types#(LAYER)::row_t [EG_WIN_ROWS-1:0] window_i,

    // Sums at every core position
    output logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][eg_types#(LAYER)::HAD9_W-1:0] had_o,
    output logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][EG_RING_W-1:0] ring_o,
    output logic [EG_QUAD_ROWS-1:0][CORE_PHI:0][eg_types#(LAYER)::CLUSTER_W-1:0] quad_o
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam bit EM        = (LAYER == EG_LAYER_EM);
  localparam int HAD9_W    = eg_types#(LAYER)::HAD9_W;
  localparam int CLUSTER_W = eg_types#(LAYER)::CLUSTER_W;
  // verilog_format: on

  // ==========================================================================
  // Hadronic and ring sums
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][HAD9_W-1:0] had_q;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][EG_RING_W-1:0] ring_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ROWS_PER_GROUP; s++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        if (EM) begin
          had_q[s][c] <= HAD9_W'(window_i[s+EG_REACH-1].column[c].had3) +
              HAD9_W'(window_i[s+EG_REACH].column[c].had3) +
              HAD9_W'(window_i[s+EG_REACH+1].column[c].had3);
        end else begin
          had_q[s][c] <= '0;
        end
        ring_q[s][c] <= EG_RING_W'(window_i[s].column[c].tot5) +
            EG_RING_W'(window_i[s+2*EG_REACH].column[c].tot5) +
            EG_RING_W'(window_i[s+EG_REACH-1].column[c].outer) +
            EG_RING_W'(window_i[s+EG_REACH].column[c].outer) +
            EG_RING_W'(window_i[s+EG_REACH+1].column[c].outer);
      end
    end
  end

  assign had_o  = had_q;
  assign ring_o = ring_q;

  // ==========================================================================
  // 2x2 sums of the seed layer
  // ==========================================================================
  // Quad (p, q) covers group rows p - 1 and p and array columns HALO - 1 + q
  // and HALO + q.
  logic [EG_QUAD_ROWS-1:0][CORE_PHI:0][CLUSTER_W-1:0] quad_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < EG_QUAD_ROWS; p++) begin
      for (int q = 0; q <= CORE_PHI; q++) begin
        quad_q[p][q] <= CLUSTER_W'(window_i[p+EG_REACH-1].pair[q]) +
            CLUSTER_W'(window_i[p+EG_REACH].pair[q]);
      end
    end
  end

  assign quad_o = quad_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  `DBK_ASSERT(sums_known_a, valid_q |-> !$isunknown({had_q, ring_q, quad_q}), clk_i, rst_ni)
`endif

endmodule

// ============================================================================
// dbk_egamma_maxima.sv : e/gamma 3x3 local maxima and saturation
// ============================================================================

module dbk_egamma_maxima
  import dbk_pkg::*;
  import dbk_egamma_pkg::*;
#(
    parameter eg_layer_e LAYER = EG_LAYER_EM
) (
    input logic clk_i,
    input logic rst_ni,

    // Window of one core group
    input eg_ctl_t                                                ctl_i,
    input eg_types#(LAYER)::row_t [              EG_WIN_ROWS-1:0] window_i,
    input logic                   [eg_types#(LAYER)::VALUE_W-1:0] threshold_i,

    // Seeds
    output eg_ctl_t                                    ctl_o,
    output logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_o,
    output logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] sat_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Seed test
  // ==========================================================================
  // Row s of the group is window row s + EG_REACH
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_q;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] sat_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ROWS_PER_GROUP; s++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        seed_q[s][c] <= window_i[s+EG_REACH].column[c].beats_row &&
            (window_i[s+EG_REACH].column[c].em > window_i[s+EG_REACH-1].column[c].em_max3) &&
            (window_i[s+EG_REACH].column[c].em >= window_i[s+EG_REACH+1].column[c].em_max3) &&
            (window_i[s+EG_REACH].column[c].em >= threshold_i) &&
            (window_i[s+EG_REACH].column[c].em != '0);
        sat_q[s][c] <= window_i[s+EG_REACH-1].column[c].sat3 ||
            window_i[s+EG_REACH].column[c].sat3 || window_i[s+EG_REACH+1].column[c].sat3;
      end
    end
  end

  assign seed_o = seed_q;
  assign sat_o  = sat_q;

  // ==========================================================================
  // Batch control
  // ==========================================================================
  eg_ctl_t [EG_SEED_STAGES-1:0] ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q[0] <= ctl_i;
      for (int g = 1; g < EG_SEED_STAGES; g++) begin
        ctl_q[g] <= ctl_q[g-1];
      end
    end
  end

  assign ctl_o = ctl_q[EG_SEED_STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT_KNOWN(ctl_known_a, ctl_o.valid, clk_i, rst_ni)

endmodule

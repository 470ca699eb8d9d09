// ============================================================================
// dbk_jet_seed_flag_chk.sv : seed spacing across row groups
// ============================================================================

module dbk_jet_seed_flag_chk
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_i
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Seeds of the group above
  // ==========================================================================
  // The frame moves by one row group every cycle, so the flags of the last
  // cycle are those of the rows just above.
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0] seed_above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_above_q <= '0;
    end else begin
      seed_above_q <= seed_i;
    end
  end

  // ==========================================================================
  // Spacing across the boundary
  // ==========================================================================
  logic seeds_too_close_above;

  always_comb begin
    seeds_too_close_above = 1'b0;
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      for (int c = 0; c < CORE_PHI; c++) begin
        for (int k = 0; k < ROWS_PER_GROUP && ROWS_PER_GROUP - i + k <= JET_HALF; k++) begin
          for (int x = c - JET_HALF; x <= c + JET_HALF; x++) begin
            if (x >= 0 && x < CORE_PHI) begin
              seeds_too_close_above |= seed_above_q[i][c] && seed_i[k][x];
            end
          end
        end
      end
    end
  end

  `DBK_ASSERT(seeds_apart_across_groups_a, !seeds_too_close_above, clk_i, rst_ni)

endmodule

bind dbk_jet_seed_flag dbk_jet_seed_flag_chk u_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .seed_i(seed_o)
);

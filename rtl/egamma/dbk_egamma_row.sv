// ============================================================================
// dbk_egamma_row.sv : e/gamma quantities of one array row
// ============================================================================

module dbk_egamma_row
  import dbk_pkg::*;
  import dbk_egamma_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       load_i,
    input  tower_row_t row_i,
    output eg_row_t    row_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Row quantities
  // ==========================================================================
  function automatic eg_row_t row_quantities(input tower_row_t row);
    eg_row_t result;
    logic [TOTAL_W-1:0] total[PHI];

    for (int a = 0; a < PHI; a++) begin
      total[a] = TOTAL_W'(row[a].em) + TOTAL_W'(row[a].had);
    end

    for (int c = 0; c < CORE_PHI; c++) begin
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

    for (int p = 0; p <= CORE_PHI; p++) begin
      result.pair[p] = EG_PAIR_W'(row[HALO-1+p].em) + EG_PAIR_W'(row[HALO+p].em);
    end

    return result;
  endfunction

  eg_row_t row_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      row_q <= row_quantities(row_i);
    end
  end

  assign row_o = row_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT(row_known_a, $past(load_i) |-> !$isunknown(row_o), clk_i, rst_ni)

endmodule

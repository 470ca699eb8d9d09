// ============================================================================
// dbk_egamma_row.sv : e/gamma quantities of one array row
// ============================================================================

module dbk_egamma_row
  import dbk_pkg::*;
  import dbk_egamma_pkg::*;
#(
    parameter eg_layer_e LAYER = EG_LAYER_EM
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   load_i,
    input  tower_row_t             row_i,
    output eg_types#(LAYER)::row_t row_o
);

  `include "dbk_assert.svh"

  typedef eg_types#(LAYER)::row_t row_t;

  // verilog_format: off
  localparam bit EM      = (LAYER == EG_LAYER_EM);
  localparam int VALUE_W = eg_types#(LAYER)::VALUE_W;
  localparam int PAIR_W  = eg_types#(LAYER)::PAIR_W;
  localparam int HAD3_W  = eg_types#(LAYER)::HAD3_W;
  // verilog_format: on

  // ==========================================================================
  // Row quantities
  // ==========================================================================
  function automatic row_t row_quantities(input tower_row_t row);
    row_t result;
    logic [TOTAL_W-1:0] total[PHI];
    logic [VALUE_W-1:0] value[PHI];

    for (int a = 0; a < PHI; a++) begin
      total[a] = TOTAL_W'(row[a].em) + TOTAL_W'(row[a].had);
      value[a] = EM ? VALUE_W'(row[a].em) : VALUE_W'(total[a]);
    end

    for (int c = 0; c < CORE_PHI; c++) begin
      int a;
      logic [VALUE_W-1:0] left;
      logic [VALUE_W-1:0] mid;
      logic [VALUE_W-1:0] right;
      a = c + HALO;
      left = value[a-1];
      mid = value[a];
      right = value[a+1];

      result.column[c].em = mid;
      result.column[c].beats_row = (mid > left) && (mid >= right);
      result.column[c].em_max3   = (left > mid) ? ((left > right) ? left : right)
                                                : ((mid > right) ? mid : right);
      if (EM) begin
        result.column[c].had3 = HAD3_W'(row[a-1].had) + HAD3_W'(row[a].had) + HAD3_W'(row[a+1].had);
      end else begin
        result.column[c].had3 = '0;
      end
      result.column[c].tot5      = EG_TOT5_W'(total[a-2]) + EG_TOT5_W'(total[a-1]) +
                                   EG_TOT5_W'(total[a]) + EG_TOT5_W'(total[a+1]) +
                                   EG_TOT5_W'(total[a+2]);
      result.column[c].outer = EG_OUTER_W'(total[a-2]) + EG_OUTER_W'(total[a+2]);
      if (EM) begin
        result.column[c].sat3 = (left == VALUE_W'(ET_SAT)) || (mid == VALUE_W'(ET_SAT)) ||
            (right == VALUE_W'(ET_SAT));
      end else begin
        result.column[c].sat3 = (row[a-1].em == ET_SAT) || (row[a].em == ET_SAT) ||
            (row[a+1].em == ET_SAT) || (row[a-1].had == ET_SAT) || (row[a].had == ET_SAT) ||
            (row[a+1].had == ET_SAT);
      end
    end

    for (int p = 0; p <= CORE_PHI; p++) begin
      if (EM) begin
        result.pair[p] = PAIR_W'(row[HALO-1+p].em) + PAIR_W'(row[HALO+p].em);
      end else begin
        result.pair[p] = PAIR_W'(total[HALO-1+p]) + PAIR_W'(total[HALO+p]);
      end
    end

    return result;
  endfunction

  row_t row_q;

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

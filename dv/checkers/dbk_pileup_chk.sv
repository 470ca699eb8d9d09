// ============================================================================
// dbk_pileup_chk.sv : row density and reciprocal checks
// ============================================================================

module dbk_pileup_chk
  import dbk_pkg::*;
#(
    parameter int COUNT_W   = $clog2(PHI + 1),
    parameter int RHO_SHIFT = 8
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [ROWS_PER_GROUP-1:0][PU_SUM_W-1:0] row_sum_i,
    input logic [ROWS_PER_GROUP-1:0][ COUNT_W-1:0] row_count_i,
    input logic [ROWS_PER_GROUP-1:0][ RECIP_W-1:0] recip_i,
    input logic [ROWS_PER_GROUP-1:0][   RHO_W-1:0] rho_i
);

  `include "dbk_assert.svh"

  localparam longint DOUBLE_UNIT = longint'(2) << 16;

  // --------------------------------------------------------------------------
  // Row sums and counts beside the density pipeline
  // --------------------------------------------------------------------------
  logic [ROWS_PER_GROUP-1:0][PU_SUM_W-1:0] sum_q;
  logic [ROWS_PER_GROUP-1:0][PU_SUM_W-1:0] sum_d1_q;
  logic [ROWS_PER_GROUP-1:0][ COUNT_W-1:0] count_q;
  logic [ROWS_PER_GROUP-1:0][ COUNT_W-1:0] count_d1_q;
  logic [ROWS_PER_GROUP-1:0][ RECIP_W-1:0] recip_q;

  always_ff @(posedge clk_i) begin
    sum_q      <= row_sum_i;
    sum_d1_q   <= sum_q;
    count_q    <= row_count_i;
    count_d1_q <= count_q;
    recip_q    <= recip_i;
  end

  // --------------------------------------------------------------------------
  // Density and reciprocal entry of each row
  // --------------------------------------------------------------------------
  // The entry is checked against round(2^16 / n) by multiplication. No entry
  // of the table is a tie, so (2r - 1) n < 2^17 < (2r + 1) n.
  logic recip_off;
  logic density_off;

  always_comb begin
    recip_off   = 1'b0;
    density_off = 1'b0;
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      longint sum;
      longint count;
      longint entry;
      longint rho;
      sum   = longint'(sum_d1_q[r]);
      count = longint'(count_d1_q[r]);
      entry = longint'(recip_q[r]);
      rho   = longint'(rho_i[r]);
      if (count == 0) begin
        recip_off |= (entry != 0);
      end else begin
        recip_off |= ((2 * entry - 1) * count >= DOUBLE_UNIT)
                  || ((2 * entry + 1) * count <= DOUBLE_UNIT);
      end
      density_off |= (rho != ((sum * entry) >> RHO_SHIFT));
    end
  end

  `DBK_ASSERT(recip_entry_rounded_a, !recip_off, clk_i, rst_ni)
  `DBK_ASSERT(density_is_row_mean_a, !density_off, clk_i, rst_ni)

endmodule

bind dbk_pileup dbk_pileup_chk #(
    .COUNT_W  (COUNT_W),
    .RHO_SHIFT(RHO_SHIFT)
) u_pileup_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .row_sum_i  (row_sum_q),
    .row_count_i(row_count_q),
    .recip_i    (recip_q),
    .rho_i      (rho_q[FRAME_ROWS-1:FRAME_ROWS-ROWS_PER_GROUP])
);

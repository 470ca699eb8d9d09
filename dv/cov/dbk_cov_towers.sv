// ============================================================================
// dbk_cov_towers.sv : tower array of one crossing from the row groups
// ============================================================================

module dbk_cov_towers
  import dbk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row-group stream into the finders
    input logic                     rows_valid_i,
    input logic       [GROUP_W-1:0] rows_group_i,
    input logic                     rows_flush_i,
    input row_group_t               rows_i,

    // Collected array, complete in the cycle of full_o
    output logic [ET_W-1:0] em_o   [ETA][PHI],
    output logic [ET_W-1:0] had_o  [ETA][PHI],
    output logic            valid_o[ETA][PHI],
    output logic            full_o
);

  logic [ET_W-1:0] em_q   [ETA][PHI];
  logic [ET_W-1:0] had_q  [ETA][PHI];
  logic            valid_q[ETA][PHI];
  logic            full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else begin
      full_q <= rows_valid_i && !rows_flush_i && int'(rows_group_i) == NUM_GROUPS - 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rows_valid_i && !rows_flush_i && int'(rows_group_i) < NUM_GROUPS) begin
      for (int k = 0; k < ROWS_PER_GROUP; k++) begin
        for (int phi = 0; phi < PHI; phi++) begin
          em_q[ROWS_PER_GROUP*int'(rows_group_i)+k][phi]    <= rows_i[k][phi].em;
          had_q[ROWS_PER_GROUP*int'(rows_group_i)+k][phi]   <= rows_i[k][phi].had;
          valid_q[ROWS_PER_GROUP*int'(rows_group_i)+k][phi] <= rows_i[k][phi].valid;
        end
      end
    end
  end

  assign em_o    = em_q;
  assign had_o   = had_q;
  assign valid_o = valid_q;
  assign full_o  = full_q;

endmodule

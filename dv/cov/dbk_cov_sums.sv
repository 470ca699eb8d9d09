// ============================================================================
// dbk_cov_sums.sv : Ex and Ey clamp cover points
// ============================================================================

module dbk_cov_sums (
    input logic clk_i,
    input logic rst_ni,
    input logic rows_done_i,
    input logic tower_sat_i,
    input logic ex_clamp_i,
    input logic ex_negative_i,
    input logic ey_clamp_i,
    input logic ey_negative_i
);

  // --------------------------------------------------------------------------
  // Clamps with no saturated tower
  // --------------------------------------------------------------------------
  logic clean;

  assign clean = rows_done_i && !tower_sat_i;

  cp_sums_ex_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clean && ex_clamp_i && !ex_negative_i);
  cp_sums_ex_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clean && ex_clamp_i && ex_negative_i);
  cp_sums_ey_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clean && ey_clamp_i && !ey_negative_i);
  cp_sums_ey_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clean && ey_clamp_i && ey_negative_i);

endmodule

// Bound into dbk_esums rather than dbk_top, so that the energy-sum unit tests
// hit these points as well as the top-level tests.
bind dbk_esums dbk_cov_sums u_cov_sums (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rows_done_i  (rows_done_q),
    .tower_sat_i  (tower_sat_q),
    .ex_clamp_i   (ex_clamp),
    .ex_negative_i(ex_shifted[EXY_SHIFTED_W-1]),
    .ey_clamp_i   (ey_clamp),
    .ey_negative_i(ey_shifted[EXY_SHIFTED_W-1])
);

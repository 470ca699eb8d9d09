// ============================================================================
// dbk_cov_lane_bind.sv : lane cover module bound into every lane receiver
// ============================================================================

bind dbk_lane_rx dbk_cov_lane u_cov_lane (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .state_i(state_q)
);

// ============================================================================
// dbk_cov_lane.sv : lane receiver state cover points
// ============================================================================

module dbk_cov_lane
  import dbk_link_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input lane_state_e state_i
);

  lane_state_e state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= LANE_HUNT;
    else state_q <= state_i;
  end

  // A bad frame while the lane verifies a new lock
  cp_lane_verify_hunt :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LANE_VERIFY && state_i == LANE_HUNT);

endmodule

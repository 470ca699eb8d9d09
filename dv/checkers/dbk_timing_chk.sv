// ============================================================================
// dbk_timing_chk.sv : crossing schedule and crossing number checks
// ============================================================================

module dbk_timing_chk
  import dbk_pkg::*;
#(
    parameter int CONFIRM_W = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 xing_start_i,
    input logic                 phase_locked_i,
    input logic                 orbit_locked_i,
    input logic [    BCN_W-1:0] orbit_length_i,
    input logic [CONFIRM_W-1:0] strobe_confirm_i,
    input logic                 marker_i,
    input logic [    BCN_W-1:0] bcn_i
);

  `include "dbk_assert.svh"

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(CROSSING_CYCLES - 1);

  // ==========================================================================
  // Cycles since the crossing start and STROBE_CONFIRM in use
  // ==========================================================================
  logic [  PHASE_W-1:0] since_q;
  logic [CONFIRM_W-1:0] confirm_q;

  // STROBE_CONFIRM is taken one cycle late as in the design. The Interface
  // gives no delay from an APB write to its register beyond the transfer, so
  // this lag cannot be seen at the ports.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q   <= '0;
      confirm_q <= '0;
    end else begin
      since_q   <= xing_start_i ? '0 : ((since_q == '1) ? since_q : since_q + 1'b1);
      confirm_q <= strobe_confirm_i;
    end
  end

  // ==========================================================================
  // Reference crossing number and orbit candidate
  // ==========================================================================
  logic [BCN_W-1:0] bcn_next;
  logic             marker_move;

  dbk_timing_ref #(
      .CONFIRM_W(CONFIRM_W)
  ) u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .xing_start_i    (xing_start_i),
      .phase_locked_i  (phase_locked_i),
      .orbit_locked_i  (orbit_locked_i),
      .marker_i        (marker_i),
      .bcn_i           (bcn_i),
      .orbit_length_i  (orbit_length_i),
      .strobe_confirm_i(confirm_q),
      .bcn_next_o      (bcn_next),
      .marker_move_o   (marker_move)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A crossing starts every nine cycles
  `DBK_ASSERT(xing_every_nine_a, phase_locked_i && !xing_start_i |-> (since_q < LAST_PHASE), clk_i,
              rst_ni)

  // The crossing number moves by one at a crossing start, unless a first or
  // confirmed orbit marker sets it to zero
  `DBK_ASSERT(single_marker_holds_bcn_a,
              xing_start_i && phase_locked_i && !marker_move |=> (bcn_i == $past(bcn_next)), clk_i,
              rst_ni)
  `DBK_ASSERT(confirmed_marker_sets_bcn_a, xing_start_i && marker_move |=> (bcn_i == '0), clk_i,
              rst_ni)

endmodule

bind dbk_timing dbk_timing_chk #(
    .CONFIRM_W(CONFIRM_W)
) u_timing_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .xing_start_i    (xing_start),
    .phase_locked_i  (phase_locked_q),
    .orbit_locked_i  (orbit_locked_q),
    .orbit_length_i  (orbit_length_i),
    .strobe_confirm_i(strobe_confirm_i),
    .marker_i        (marker),
    .bcn_i           (bcn_q)
);

// ============================================================================
// dbk_timing_chk.sv : crossing schedule and crossing number checks
// ============================================================================

module dbk_timing_chk
  import dbk_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             xing_start_i,
    input logic             phase_locked_i,
    input logic             orbit_locked_i,
    input logic             confirm_single_i,
    input logic             marker_i,
    input logic             marker_unexpected_i,
    input logic [BCN_W-1:0] bcn_next_i,
    input logic [BCN_W-1:0] bcn_i
);

  `include "dbk_assert.svh"

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(CROSSING_CYCLES - 1);

  // ==========================================================================
  // Cycles since the crossing start and the last off-position marker
  // ==========================================================================
  logic [PHASE_W-1:0] since_q;
  logic               cand_valid_q;
  logic [  BCN_W-1:0] cand_bcn_q;
  logic               marker_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q      <= '0;
      cand_valid_q <= 1'b0;
      cand_bcn_q   <= '0;
    end else begin
      since_q <= xing_start_i ? '0 : ((since_q == '1) ? since_q : since_q + 1'b1);
      if (marker_unexpected_i) begin
        cand_valid_q <= 1'b1;
        cand_bcn_q   <= bcn_next_i;
      end
    end
  end

  assign marker_move = marker_i && (!orbit_locked_i || confirm_single_i
                                    || (cand_valid_q && (cand_bcn_q == bcn_next_i)));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A crossing starts every nine cycles
  `DBK_ASSERT(xing_every_nine_a, phase_locked_i && !xing_start_i |-> (since_q < LAST_PHASE), clk_i,
              rst_ni)

  // The crossing number moves by one at a crossing start, unless a first or
  // confirmed orbit marker sets it to zero
  `DBK_ASSERT(single_marker_holds_bcn_a,
              xing_start_i && phase_locked_i && !marker_move |=> (bcn_i == $past(bcn_next_i)),
              clk_i, rst_ni)

endmodule

bind dbk_timing dbk_timing_chk u_timing_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .xing_start_i       (xing_start),
    .phase_locked_i     (phase_locked_q),
    .orbit_locked_i     (orbit_locked_q),
    .confirm_single_i   (confirm_single_q),
    .marker_i           (marker),
    .marker_unexpected_i(marker_unexpected),
    .bcn_next_i         (bcn_next_q),
    .bcn_i              (bcn_q)
);

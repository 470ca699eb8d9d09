// ============================================================================
// spy_playback.sv : every output equal, crossing phase as dbk_timing drives it
// ============================================================================

module miter_top (
    input logic clk_i
);

  `include "ports.svh"

  localparam int LAST_PHASE = 8;

  (* anyseq *) logic                 rst_ni;
  (* anyseq *) logic [W_phase_i-1:0] phase;
  (* anyseq *) logic                 xing_start;
  logic                              trigger;
  logic                              first_q = 1'b1;
  logic              [W_phase_i-1:0] phase_q;

  miter u_miter (
      .in_clk_i       (clk_i),
      .in_rst_ni      (rst_ni),
      .in_phase_i     (phase),
      .in_xing_start_i(xing_start),
      .trigger        (trigger)
  );

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    phase_q <= phase;
  end

  // Phase 0 to 8, a crossing starts only at phase 0, and a phase other than
  // 0 follows its predecessor, because a restart moves the phase to 0
  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (phase <= W_phase_i'(LAST_PHASE));
    if (xing_start) assume (phase == '0);
    if (!rst_ni) assume (phase == '0 && !xing_start);
    if (!first_q && phase != '0) assume (phase == phase_q + 1'b1);
    assert (!trigger);
  end

endmodule

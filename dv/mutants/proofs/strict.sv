// ============================================================================
// strict.sv : every output equal, from reset on
// ============================================================================

module miter_top (
    input logic clk_i
);

  (* anyseq *) logic rst_ni;
  logic              trigger;
  logic              first_q = 1'b1;

  miter u_miter (
      .in_clk_i (clk_i),
      .in_rst_ni(rst_ni),
      .trigger  (trigger)
  );

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Both copies start in reset, later resets are free
  always_comb begin
    if (first_q) assume (!rst_ni);
    assert (!trigger);
  end

endmodule

// ============================================================================
// fv_clock_gate.sv : formal check of the clock-gate model (multiclock)
// ============================================================================

// The solver steps a global clock, and clk toggles on every step, so each
// flip-flop and the gate latch see the real waveform of clk (multiclock on).
// Registers on the gated clock must hold what their twins on clk with a load
// enable hold, for free data, enables and test enables, from the rising edge.

module fv_clock_gate (
    input logic       gclk_i,
    input logic       en_i,
    input logic       test_en_i,
    input logic [3:0] data_i
);

  logic       clk = 1'b0;
  logic       en_q = 1'b0;
  logic       test_en_q = 1'b0;
  logic [3:0] data_q = '0;
  logic       gclk;
  logic [3:0] gated_q = '0, gated2_q = '0, twin_q = '0, twin2_q = '0;

  always @(posedge gclk_i) clk <= !clk;

  always @(posedge clk) begin
    en_q      <= en_i;
    test_en_q <= test_en_i;
    data_q    <= data_i;
  end

  dbk_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (en_q),
      .test_en_i(test_en_q),
      .clk_o    (gclk)
  );

  // A gated register, and one on the gated clock fed by it
  always @(posedge gclk) begin
    gated_q  <= data_q;
    gated2_q <= gated_q + 4'd1;
  end

  always @(posedge clk) begin
    if (en_q || test_en_q) begin
      twin_q  <= data_q;
      twin2_q <= twin_q + 4'd1;
    end
  end

  always @(*) begin
    assert (gated_q == twin_q);
    assert (gated2_q == twin2_q);
    assert (!gclk || clk);
  end

endmodule

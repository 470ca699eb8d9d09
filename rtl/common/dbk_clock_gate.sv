// ============================================================================
// dbk_clock_gate.sv : integrated clock gate, latch and AND
// ============================================================================

// The enable is taken by a latch that is open while the clock is low and
// closed while it is high, so the gated clock carries whole pulses only. An
// enable from a register on the rising edge of clk_i opens the gate for the
// next rising edge. The gated rising edge is the clk_i edge itself, so
// registers on clk_o sample the same values as registers on clk_i at that edge.
// test_en_i opens the gate regardless of en_i, as the scan enable of the cell
// does. It may change at any time, while en_i must meet the rules below. Users
// without scan may tie it to 0, or to the asserted reset so that registers
// with an asynchronous reset also see clock edges during reset, as registers
// on clk_i do (simulation applies the reset level at those edges).

module dbk_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef DBK_ASAP7_MACROS

  // --------------------------------------------------------------------------
  // ASAP7 integrated clock gate (latch_posedge_precontrol)
  // --------------------------------------------------------------------------
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  // --------------------------------------------------------------------------
  // Behavioral and formal model, the function of the ICG cell
  // --------------------------------------------------------------------------
  logic en_latch_q;

  always_latch begin
    if (!clk_i) begin
      en_latch_q = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch_q;

`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The enable must come from a register on the rising edge of clk_i (or be
  // held across the high phase): it may change in the time step of a rising
  // edge, after that edge, or while the clock is low, but not later in the
  // high phase. It must be known at every rising edge once the clock runs.
  // The test enable is exempt from the first rule.
  realtime rise_time = 0.0;
  bit      checks_armed = 1'b0;

  always @(posedge clk_i) begin
    rise_time    <= $realtime;
    checks_armed <= 1'b1;
  end

  always @(en_i) begin
    if (checks_armed && clk_i === 1'b1 && $realtime != rise_time) begin
      enable_stable_a :
      assert (1'b0)
      else $error("%m: clock gate enable changed while the clock was high");
    end
  end

  always @(posedge clk_i) begin
    if (checks_armed) begin
      enable_known_a :
      assert (!$isunknown(en_i) && !$isunknown(test_en_i))
      else $error("%m: clock gate enable unknown at a rising edge");
    end
  end

  // The gated clock is high only while the clock is high
  always @(clk_o) begin
    gated_within_clock_a :
    assert (clk_o !== 1'b1 || clk_i === 1'b1)
    else $error("%m: gated clock high while the clock is low");
  end
`endif

endmodule

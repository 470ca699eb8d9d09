// ============================================================================
// ICGx1_ASAP7_75t_R.v : integrated clock gate model for Verilator
// ============================================================================

// Yosys cannot read the state table of the clock gate from Liberty, so the
// cell is modelled here from that table: a latch open while CLK is low takes
// ENA or SE, and GCLK is CLK and the latch.

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_latch;

  always @(CLK or ENA or SE) begin
    if (!CLK) begin
      enable_latch <= ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latch;

endmodule

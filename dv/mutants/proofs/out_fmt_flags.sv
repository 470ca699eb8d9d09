// ============================================================================
// out_fmt_flags.sv : every output equal, unused flag bits zero
// ============================================================================

module miter_top (
    input logic clk_i
);

  `include "ports.svh"

  // Word 19 of the 28-word record holds the saturation flags in bits [6:0]
  localparam int RECORD_WORDS = 28;
  localparam int FLAG_WORD    = 19;
  localparam int FLAG_BITS    = 7;
  localparam int WORD_W       = W_record_q / RECORD_WORDS;
  localparam int SPARE_LSB    = FLAG_WORD * WORD_W + FLAG_BITS;
  localparam int SPARE_W      = WORD_W - FLAG_BITS;

  (* anyseq *) logic                  rst_ni;
  logic                               trigger;
  logic                               first_q = 1'b1;
  logic              [W_record_q-1:0] gold_record;
  logic              [W_record_q-1:0] gate_record;

  miter u_miter (
      .in_clk_i     (clk_i),
      .in_rst_ni    (rst_ni),
      .gold_record_q(gold_record),
      .gate_record_q(gate_record),
      .trigger      (trigger)
  );

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // The spare bits of the flag word are asserted zero in both copies, so that
  // induction does not start from a record that the formatter never builds
  always_comb begin
    if (first_q) assume (!rst_ni);
    assert (!trigger);
    assert (gold_record[SPARE_LSB+:SPARE_W] == '0);
    assert (gate_record[SPARE_LSB+:SPARE_W] == '0);
  end

endmodule

// ============================================================================
// dbk_ram_noise.sv : simulation read data of a RAM between reads
// ============================================================================

`ifndef SYNTHESIS

module dbk_ram_noise #(
    parameter int WIDTH = 64
) (
    input  logic             clk_i,
    output logic [WIDTH-1:0] noise_o
);

  `include "dbk_assert.svh"

  localparam int STATE_W = 64;
  localparam int COPIES = (WIDTH + STATE_W - 1) / STATE_W;

  // Xorshift state, seeded at start-up because the RAM it stands for has no
  // reset. A nonzero state never reaches zero, so the word never stops changing.
  logic [STATE_W-1:0] state_q = 64'h9e37_79b9_7f4a_7c15;
  logic [STATE_W-1:0] shift_a;
  logic [STATE_W-1:0] shift_b;

  assign shift_a = state_q ^ (state_q << 13);
  assign shift_b = shift_a ^ (shift_a >> 7);

  always_ff @(posedge clk_i) begin
    state_q <= shift_b ^ (shift_b << 17);
  end

  assign noise_o = WIDTH'({COPIES{state_q}});

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(noise_nonzero_a, state_q != '0, clk_i, 1'b1)

endmodule

`endif

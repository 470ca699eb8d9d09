// ============================================================================
// dbk_apb_slave_chk.sv : wait states of an APB access
// ============================================================================

module dbk_apb_slave_chk (
    input logic pclk_i,
    input logic prst_ni,
    input logic psel_i,
    input logic penable_i,
    input logic pready_i
);

  `include "dbk_assert.svh"

  // The limit leaves room for slow units behind the register bus
  localparam int WAIT_LIMIT = 256;
  localparam int WAIT_W = $clog2(WAIT_LIMIT + 1);

  logic [WAIT_W-1:0] wait_q;

  // Pclk cycles of the access so far
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      wait_q <= '0;
    end else if (!(psel_i && penable_i) || pready_i) begin
      wait_q <= '0;
    end else if (wait_q != WAIT_W'(WAIT_LIMIT)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  `DBK_ASSERT(bridge_response_bounded_a, wait_q < WAIT_W'(WAIT_LIMIT), pclk_i, prst_ni)

endmodule

bind dbk_apb_slave dbk_apb_slave_chk u_apb_slave_chk (
    .pclk_i   (pclk_i),
    .prst_ni  (prst_ni),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pready_i (pready_q)
);

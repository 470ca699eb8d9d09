// ============================================================================
// reg_master_aligned.sv : every output equal, word-aligned bridge addresses
// ============================================================================

module miter_top (
    input logic clk_i
);

  `include "ports.svh"

  localparam int ADDR_LSB = W_req_wdata_i + W_req_strb_i;

  (* anyseq *) logic                    rst_ni;
  (* anyseq *) logic [W_req_addr_i-1:0] addr;
  logic                                 trigger;
  logic                                 first_q = 1'b1;
  logic              [W_reg_req_o-1:0]  gold_bus;
  logic              [W_reg_req_o-1:0]  gate_bus;

  miter u_miter (
      .in_clk_i      (clk_i),
      .in_rst_ni     (rst_ni),
      .in_req_addr_i ({addr[W_req_addr_i-1:2], 2'b00}),
      .gold_reg_req_o(gold_bus),
      .gate_reg_req_o(gate_bus),
      .trigger       (trigger)
  );

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // The APB half clears bits [1:0] of every address it passes on. The bus
  // address of both copies is asserted aligned as well, so that induction
  // does not start from an address that the bridge never holds.
  always_comb begin
    if (first_q) assume (!rst_ni);
    assert (!trigger);
    assert (gold_bus[ADDR_LSB+:2] == 2'b00);
    assert (gate_bus[ADDR_LSB+:2] == 2'b00);
  end

endmodule

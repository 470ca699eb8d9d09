// ============================================================================
// dbk_reset_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module dbk_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "dbk_assert.svh"

  logic [STAGES-1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[STAGES-1];

  `DBK_ASSERT_KNOWN(reset_out_known_a, rst_no, clk_i, rst_ni)

endmodule

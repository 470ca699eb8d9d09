// ============================================================================
// dbk_reg_master_chk.sv : register bus accesses in flight
// ============================================================================

module dbk_reg_master_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic bus_valid_i,
    input logic rsp_ready_i
);

  `include "dbk_assert.svh"

  logic in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
    end else if (bus_valid_i) begin
      in_flight_q <= 1'b1;
    end else if (rsp_ready_i) begin
      in_flight_q <= 1'b0;
    end
  end

  `DBK_ASSERT(bridge_one_in_flight_a, bus_valid_i |-> !in_flight_q, clk_i, rst_ni)

endmodule

bind dbk_reg_master dbk_reg_master_chk u_reg_master_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .bus_valid_i(bus_q.valid),
    .rsp_ready_i(rsp_q.ready)
);

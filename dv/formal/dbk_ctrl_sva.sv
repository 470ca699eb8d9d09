// ============================================================================
// dbk_ctrl_sva.sv : register bridge response checks, bound into dbk_ctrl
// ============================================================================

module dbk_ctrl_sva
  import dbk_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      pclk_i,
    input logic                      prst_n,
    input logic                      core_rst_async_ni,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic     [REG_ADDR_W-1:0] paddr_i,
    input logic     [REG_DATA_W-1:0] pwdata_i,
    input logic     [REG_DATA_W-1:0] prdata_o,
    input logic                      pready_o,
    input logic                      pslverr_o,
    input reg_req_t                  reg_req_o,
    input reg_rsp_t                  bus_rsp
);

  `include "dbk_assert.svh"

  // Last request on the register bus and its response. They hold across a
  // core reset, as the response fields of the bridge do, because a response
  // that crossed before the reset indication is still served.
  reg_req_t                  sva_req_q;
  logic     [REG_DATA_W-1:0] sva_rdata_q;
  logic                      sva_error_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni && reg_req_o.valid) begin
      sva_req_q <= reg_req_o;
    end
    if (rst_ni && bus_rsp.ready) begin
      sva_rdata_q <= bus_rsp.rdata;
      sva_error_q <= bus_rsp.error;
    end
  end

  // A response without error is the one of the request made for this access
  `DBK_ASSERT(
      bridge_response_of_access_a,
      pready_o && !pslverr_o |-> (sva_req_q.addr == {paddr_i[REG_ADDR_W-1:2], 2'b00}) && (sva_req_q.write == pwrite_i) && (!pwrite_i || (sva_req_q.wdata == pwdata_i)) && !sva_error_q && (pwrite_i || (prdata_o == sva_rdata_q)),
      pclk_i, prst_n)

  // Core reset history and wait states of the access
  localparam int SVA_WAIT_W = 4;
  localparam int SVA_RESET_WAIT_LIMIT = 8;

  logic                  sva_core_released;
  logic [SVA_WAIT_W-1:0] sva_wait;

  dbk_apb_access_track #(
      .WAIT_W(SVA_WAIT_W)
  ) u_access_track (
      .pclk_i            (pclk_i),
      .prst_ni           (prst_n),
      .core_rst_async_ni (core_rst_async_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pready_i          (pready_o),
      .core_reset_hit_o  (),
      .core_release_hit_o(sva_core_released),
      .wait_o            (sva_wait)
  );

  // With the core in reset throughout, PSLVERR within eight wait states
  `DBK_ASSERT(
      bridge_error_in_reset_a,
      psel_i && penable_i && !sva_core_released |-> (pready_o ? pslverr_o : (sva_wait < SVA_WAIT_W'(SVA_RESET_WAIT_LIMIT))),
      pclk_i, prst_n)

endmodule

bind dbk_ctrl dbk_ctrl_sva u_ctrl_sva (.*);

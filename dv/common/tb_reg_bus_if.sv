// ============================================================================
// tb_reg_bus_if.sv : internal register bus between testbench and unit
// ============================================================================

interface tb_reg_bus_if (
    input logic clk
);
  import dbk_pkg::*;

  reg_req_t req;
  reg_rsp_t rsp;

endinterface

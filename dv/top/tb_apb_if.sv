// ============================================================================
// tb_apb_if.sv : APB4 signals between testbench master and DUT
// ============================================================================

interface tb_apb_if (
    input logic pclk
);
  import dbk_pkg::*;

  logic                  presetn;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [REG_ADDR_W-1:0] paddr;
  logic [REG_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [REG_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

endinterface

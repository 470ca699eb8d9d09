// ============================================================================
// tb_apb_if.sv : APB4 signals between testbench master and DUT
// ============================================================================

interface tb_apb_if (
    input logic pclk
);
  timeunit 1ps; timeprecision 1ps;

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

  int                    protocol_errors;

  // --------------------------------------------------------------------------
  // APB4 protocol
  // --------------------------------------------------------------------------
  wire                   setup_phase = psel && !penable;
  wire                   access_phase = psel && penable;
  wire                   waiting = access_phase && !pready;

  a_enable_after_setup :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(penable) |-> $past(setup_phase))
  else begin
    protocol_errors++;
    $error("APB: penable rose without a setup phase");
  end

  a_setup_to_access :
  assert property (@(posedge pclk) disable iff (!presetn) setup_phase |=> access_phase)
  else begin
    protocol_errors++;
    $error("APB: setup phase not followed by an access phase");
  end

  a_request_stable :
  assert property (@(posedge pclk) disable iff (!presetn) setup_phase || waiting |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ) && (!pwrite || $stable(
      pwdata
  )))
  else begin
    protocol_errors++;
    $error("APB: request changed before pready_o");
  end

  a_held_until_ready :
  assert property (@(posedge pclk) disable iff (!presetn) waiting |=> access_phase)
  else begin
    protocol_errors++;
    $error("APB: access withdrawn before pready_o");
  end

  a_read_strobes :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !pwrite |-> pstrb == '0)
  else begin
    protocol_errors++;
    $error("APB: pstrb_i set on a read");
  end

  a_ready_known :
  assert property (@(posedge pclk) disable iff (!presetn) access_phase |-> !$isunknown(pready))
  else begin
    protocol_errors++;
    $error("APB: pready_o unknown in an access phase");
  end

  a_response_known :
  assert property (@(posedge pclk) disable iff (!presetn) access_phase && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || pslverr || !$isunknown(
      prdata
  )))
  else begin
    protocol_errors++;
    $error("APB: pslverr_o or prdata_o unknown at pready_o");
  end

  a_enable_drops :
  assert property (@(posedge pclk) disable iff (!presetn) access_phase && pready |=> !penable)
  else begin
    protocol_errors++;
    $error("APB: penable_i held after the transfer completed");
  end

endinterface

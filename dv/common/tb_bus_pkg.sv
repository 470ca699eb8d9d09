// ============================================================================
// tb_bus_pkg.sv : register bus master shared by the unit testbenches
// ============================================================================

package tb_bus_pkg;

  import dbk_pkg::*;

  localparam int STRB_W = REG_DATA_W / 8;

  // --------------------------------------------------------------------------
  // Result of one access
  // --------------------------------------------------------------------------
  typedef struct {
    bit                    answered;
    logic [REG_DATA_W-1:0] rdata;
    logic                  error;
    int                    latency;
    int                    responses;
    bit                    stray;
  } reg_result_t;

  // --------------------------------------------------------------------------
  // Byte strobes
  // --------------------------------------------------------------------------
  function automatic logic [REG_DATA_W-1:0] strobe_mask(input logic [STRB_W-1:0] strb);
    logic [REG_DATA_W-1:0] mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction

  function automatic logic [REG_DATA_W-1:0] merge_strobes(input logic [REG_DATA_W-1:0] old_value,
                                                          input logic [REG_DATA_W-1:0] wdata,
                                                          input logic [STRB_W-1:0] strb);
    logic [REG_DATA_W-1:0] mask;
    mask = strobe_mask(strb);
    return (old_value & ~mask) | (wdata & mask);
  endfunction

  // --------------------------------------------------------------------------
  // Bus master
  // --------------------------------------------------------------------------
  // The request is driven on a falling edge for one cycle. The response is
  // then sampled on each falling edge of a fixed window, so a late or repeated
  // response is counted instead of ending the access. Latency 1 is a response
  // registered in the request cycle.
  class reg_bus_master;
    virtual tb_reg_bus_if bus;
    int                   window;

    function new(virtual tb_reg_bus_if bus, int window);
      this.bus    = bus;
      this.window = window;
    endfunction

    task automatic idle();
      bus.req = '0;
    endtask

    task automatic access (input bit write, input logic [REG_ADDR_W-1:0] addr,
                           input logic [REG_DATA_W-1:0] wdata, input logic [STRB_W-1:0] strb,
                           output reg_result_t result);
      @(negedge bus.clk);
      bus.req.valid = 1'b1;
      bus.req.write = write;
      bus.req.addr  = addr;
      bus.req.wdata = wdata;
      bus.req.strb  = strb;
      @(negedge bus.clk);
      bus.req.valid    = 1'b0;
      result.answered  = 1'b0;
      result.rdata     = '0;
      result.error     = 1'b0;
      result.latency   = 0;
      result.responses = 0;
      result.stray     = 1'b0;
      for (int cycle = 1; cycle <= window; cycle++) begin
        if (bus.rsp.ready) begin
          if (!result.answered) begin
            result.answered = 1'b1;
            result.rdata    = bus.rsp.rdata;
            result.error    = bus.rsp.error;
            result.latency  = cycle;
          end
          result.responses++;
        end else if (bus.rsp !== '0) begin
          result.stray = 1'b1;
        end
        @(negedge bus.clk);
      end
      bus.req = '0;
    endtask
  endclass

endpackage

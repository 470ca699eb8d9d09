// ============================================================================
// tb_reg_bus_access.svh : checked register access of a unit testbench
// ============================================================================

// Included in a testbench module that has clk, rst_n, bus_if, reg_bus, fail()
// and the counter rsp_count.

always @(posedge clk) begin
  if (bus_if.rsp.ready) rsp_count++;
  if (rst_n && !bus_if.rsp.ready && (bus_if.rsp.error || bus_if.rsp.rdata != '0)) begin
    fail("response fields not zero outside ready");
  end
end

task automatic bus_access(input logic write, input logic [19:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                          output logic answered);
  reg_result_t result;
  reg_bus.access(write, addr, wdata, strb, result);
  if (result.responses > 1) begin
    fail($sformatf("%0d responses to one request at %05h", result.responses, addr));
  end
  answered = result.answered;
  rdata    = result.rdata;
  error    = result.error;
endtask

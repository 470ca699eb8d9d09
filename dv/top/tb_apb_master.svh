// ============================================================================
// tb_apb_master.svh : APB4 master on pclk_i
// ============================================================================

class tb_apb_master;

  virtual tb_apb_if vif;
  int               timeout_cycles = 4000;
  longint           transfers;
  longint           abandoned;
  longint           reset_cycle;
  bit               log_setup;
  longint           setup_cycle;

  function new(virtual tb_apb_if apb_if);
    vif       = apb_if;
    log_setup = 0;
  endfunction

  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // The setup phase is driven at once, so a call right after a reset edge
  // puts the access in the first pclk cycle after the reset ends.
  task automatic access (input bit write, input logic [REG_ADDR_W-1:0] addr,
                         input logic [REG_DATA_W-1:0] wdata, input logic [3:0] strb,
                         output logic [REG_DATA_W-1:0] rdata, output bit err, output bit done);
    int    waited;
    string line;
    waited = 0;
    done   = 0;
    err    = 0;
    rdata  = '0;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : REG_DATA_W'($urandom());
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom());
    @(posedge vif.pclk);
    setup_cycle = cycle_at($time);
    if (vif.presetn !== 1'b1) begin
      abandon(write, addr, wdata, strb);
      return;
    end
    vif.penable <= 1'b1;
    forever begin
      @(posedge vif.pclk);
      if (vif.presetn !== 1'b1) begin
        abandon(write, addr, wdata, strb);
        return;
      end
      if (vif.pready === 1'b1) break;
      if (vif.pready !== 1'b0) fail("pready_o unknown");
      waited++;
      if (waited > timeout_cycles) begin
        fail($sformatf("APB access to %05x timed out", addr));
        idle();
        return;
      end
    end
    rdata = vif.prdata;
    err   = vif.pslverr;
    done  = 1;
    transfers++;
    if (err !== 1'b0 && err !== 1'b1) fail("pslverr_o unknown");
    if (write) begin
      line = $sformatf("%0d W %05x %08x %01x %0d %08x", cycle_at($time), addr, wdata, strb, err,
                       rdata);
    end else begin
      line = $sformatf("%0d R %05x %08x 0 %0d", cycle_at($time), addr, rdata, err);
    end
    if (log_setup) line = $sformatf("%s %0d", line, setup_cycle);
    $fdisplay(apb_fd, "%s", line);
    idle();
  endtask

  // An abandoned write may still take effect, so it is logged with err A
  function void abandon(bit write, logic [REG_ADDR_W-1:0] addr, logic [REG_DATA_W-1:0] wdata,
                        logic [3:0] strb);
    abandoned++;
    note($sformatf("APB %s at %05x abandoned by reset", access_name(write), addr));
    $fdisplay(apb_fd, "%0d %s %05x %08x %01x A", reset_cycle, write ? "W" : "R", addr,
              write ? wdata : '0, write ? strb : 4'h0);
    idle();
  endfunction

  function string access_name(bit write);
    if (write) return "write";
    return "read";
  endfunction

  // APB reset, asserted and released at pclk edges
  task automatic reset_assert();
    @(posedge vif.pclk);
    vif.presetn <= 1'b0;
    idle();
    reset_cycle = cycle_at($time) + 1;
    $fdisplay(reset_fd, "%0d apb assert", reset_cycle);
  endtask

  task automatic reset_release();
    @(posedge vif.pclk);
    vif.presetn <= 1'b1;
    $fdisplay(reset_fd, "%0d apb release", cycle_at($time) + 1);
  endtask

endclass

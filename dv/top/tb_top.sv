// ============================================================================
// tb_top.sv : Dubreka-CJT top-level testbench
// ============================================================================

module tb_top;

  timeunit 1ps; timeprecision 1ps;

  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import tb_pkg::*;

  // --------------------------------------------------------------------------
  // Clocks, resets and DUT signals
  // --------------------------------------------------------------------------
  logic                           clk_i = 1'b0;
  logic                           pclk_free = 1'b0;
  logic                           pclk_i;
  bit                             pclk_same;
  logic                           rst_ni = 1'b1;

  logic       [    NUM_LANES-1:0] link_valid_i = '0;
  lane_word_t [    NUM_LANES-1:0] link_data_i = '0;
  logic                           bc_strobe_i = 1'b0;
  logic                           orbit_i = 1'b0;
  logic                           l1a_i = 1'b0;
  logic                           ecr_i = 1'b0;
  logic                           out_valid_o;
  logic                           out_first_o;
  lane_word_t [NUM_OUT_LANES-1:0] out_data_o;
  logic       [       WORD_W-1:0] ro_tdata_o;
  logic                           ro_tvalid_o;
  logic                           ro_tlast_o;
  logic                           ro_tready_i = 1'b0;
  logic                           busy_o;

  // APB clock unrelated to the core clock unless +pclk_same
  localparam int PCLK_HALF_PS = 3665;
  localparam int PCLK_OFFSET_PS = 500;

  always #(CLK_PERIOD_PS / 2) clk_i = ~clk_i;

  initial begin
    if ($test$plusargs("pclk_same")) pclk_same = 1;
    #(PCLK_OFFSET_PS);
    forever #(PCLK_HALF_PS) pclk_free = ~pclk_free;
  end

  assign pclk_i = pclk_same ? clk_i : pclk_free;

  tb_apb_if apb_if (.pclk(pclk_i));

  dbk_top u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_valid_i(link_valid_i),
      .link_data_i (link_data_i),
      .bc_strobe_i (bc_strobe_i),
      .orbit_i     (orbit_i),
      .l1a_i       (l1a_i),
      .ecr_i       (ecr_i),
      .out_valid_o (out_valid_o),
      .out_first_o (out_first_o),
      .out_data_o  (out_data_o),
      .ro_tdata_o  (ro_tdata_o),
      .ro_tvalid_o (ro_tvalid_o),
      .ro_tlast_o  (ro_tlast_o),
      .ro_tready_i (ro_tready_i),
      .busy_o      (busy_o),
      .pclk_i      (pclk_i),
      .presetn_i   (apb_if.presetn),
      .psel_i      (apb_if.psel),
      .penable_i   (apb_if.penable),
      .pwrite_i    (apb_if.pwrite),
      .paddr_i     (apb_if.paddr),
      .pwdata_i    (apb_if.pwdata),
      .pstrb_i     (apb_if.pstrb),
      .pprot_i     (apb_if.pprot),
      .prdata_o    (apb_if.prdata),
      .pready_o    (apb_if.pready),
      .pslverr_o   (apb_if.pslverr)
  );

  // --------------------------------------------------------------------------
  // Models
  // --------------------------------------------------------------------------
  tb_reg_model  regs;
  tb_timing     timing;
  tb_link_phy   phy;
  tb_gt_sink    gt;
  tb_ro_sink    ro;
  tb_apb_master apb;

  string        test_name = "smoke";
  string        out_dir = ".";
  int           seed = 1;
  longint       max_cycles = 200000;
  bit           core_reset_request = 1'b1;
  bit           core_in_reset = 1'b1;
  bit           started;
  int           reset_edges;
  longint       events_at_clear;

  // --------------------------------------------------------------------------
  // Core-domain step
  // --------------------------------------------------------------------------
  // Outputs are read as present at edge `cycle`, and the inputs for edge
  // `cycle + 1` are set with non-blocking assignments.
  always @(posedge clk_i) begin
    if (started) begin
      if (rst_ni) begin
        reset_edges = 0;
        gt.sample(cycle, out_valid_o, out_first_o, out_data_o);
        ro.sample(cycle, ro_tvalid_o, ro_tready_i, ro_tdata_o, ro_tlast_o, busy_o);
      end else begin
        reset_edges++;
        gt.reset_core();
        ro.reset_core();
        if (reset_edges > 1 && (out_valid_o !== 1'b0 || ro_tvalid_o !== 1'b0 || busy_o !== 1'b0)) begin
          fail("outputs not idle during core reset");
        end
      end

      timing.step(cycle + 1);
      phy.step(cycle + 1, timing);
      bc_strobe_i  <= timing.strobe;
      orbit_i      <= timing.orbit;
      l1a_i        <= timing.l1a;
      ecr_i        <= timing.ecr;
      link_valid_i <= phy.valid;
      for (int lane = 0; lane < NUM_LANES; lane++) link_data_i[lane] <= phy.data[lane];
      ro_tready_i <= ro.next_ready();

      if (core_reset_request == rst_ni) begin
        rst_ni <= !core_reset_request;
        if (core_reset_request) $fdisplay(reset_fd, "%0d core assert", cycle + 1);
        else $fdisplay(reset_fd, "%0d core release", cycle + 1);
      end

      if (timing.strobe || timing.orbit || timing.l1a || timing.ecr) begin
        $fdisplay(timing_fd, "%0d %0d %0d %0d %0d", cycle + 1, timing.strobe, timing.orbit,
                  timing.l1a, timing.ecr);
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (phy.valid[lane]) $fdisplay(links_fd, "%0d %0d %016x", cycle + 1, lane, phy.data[lane]);
      end

      if (gt.armed && gt.last_cycle >= 0 && cycle > gt.last_cycle + STALL_CYCLES) begin
        fail($sformatf("no output frame for %0d cycles", STALL_CYCLES));
        finish_test();
      end
      if (cycle >= max_cycles) begin
        fail($sformatf("cycle watchdog expired at %0d cycles", max_cycles));
        finish_test();
      end
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // AXI4-Stream rules on the readout port
  // --------------------------------------------------------------------------
  property p_valid_held;
    @(posedge clk_i) disable iff (!rst_ni) ro_tvalid_o && !ro_tready_i |=> ro_tvalid_o;
  endproperty

  property p_data_stable;
    @(posedge clk_i) disable iff (!rst_ni) ro_tvalid_o && !ro_tready_i |=> $stable(
        ro_tdata_o
    ) && $stable(
        ro_tlast_o
    );
  endproperty

  a_valid_held :
  assert property (p_valid_held)
  else fail("ro_tvalid_o dropped before ro_tready_i");

  a_data_stable :
  assert property (p_data_stable)
  else fail("ro_tdata_o or ro_tlast_o changed while stalled");

  // APB4 rule on the master side, checked so that a testbench fault shows
  a_apb_setup :
  assert property (@(posedge pclk_i) disable iff (!apb_if.presetn) apb_if.penable |-> apb_if.psel)
  else fail("penable_i without psel_i");

  `include "tb_scenarios.svh"

endmodule

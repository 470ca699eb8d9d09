// ============================================================================
// fv_bridge.sv : proof harness of the register bridge across resets
// ============================================================================

// Both clocks and both resets are free inputs. The proof runs with
// multiclock on, so every flop updates only on an edge of its own clock.
// With FV_BRIDGE_READY the access-time proofs add assumptions only, so a
// trace of theirs is also a trace of the other bridge proofs.
module fv_bridge
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
(
    input logic init_i,
    input logic pclk_i,
    input logic clk_i,
    input logic presetn_i,
    input logic rst_ni,

    // Free APB master choices
    input logic                  start_i,
    input logic                  write_i,
    input logic [           8:0] offset_i,
    input logic [REG_DATA_W-1:8] wdata_i,
    input logic [           3:0] strb_i,

    // Free register bus slave choices
    input logic respond_i
);

  localparam int ID_W = 8;
  localparam int WAIT_W = 6;
  localparam int ACCESS_WAIT_LIMIT = 22;
  localparam int RESET_WAIT_LIMIT = 8;
  localparam int STRB_W = REG_DATA_W / 8;

  // Both resets are asserted in the initial state
  always_comb begin
    if (init_i) begin
      assume (!presetn_i && !rst_ni);
    end
  end

  // ==========================================================================
  // Core reset as in dbk_top
  // ==========================================================================
  logic core_rst_n;

  dbk_reset_sync u_core_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  // ==========================================================================
  // APB master: one access at a time, dropped by the APB reset
  // ==========================================================================
  logic                  psel_q;
  logic                  penable_q;
  logic                  pwrite_q;
  logic [REG_ADDR_W-1:0] paddr_q;
  logic [REG_DATA_W-1:0] pwdata_q;
  logic [    STRB_W-1:0] pstrb_q;
  logic [      ID_W-1:0] id_q;
  logic [REG_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
      pwrite_q  <= 1'b0;
      paddr_q   <= '0;
      pwdata_q  <= '0;
      pstrb_q   <= '0;
    end else if (!psel_q) begin
      if (start_i) begin
        psel_q   <= 1'b1;
        pwrite_q <= write_i;
        paddr_q  <= LANE_BASE + REG_ADDR_W'({offset_i, 2'b00});
        pwdata_q <= {wdata_i, id_q};
        pstrb_q  <= strb_i;
      end
    end else if (!penable_q) begin
      penable_q <= 1'b1;
    end else if (pready) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
    end
  end

  // Every access carries a new identifier in its low data bits
  always_ff @(posedge pclk_i) begin
    if (presetn_i && !psel_q && start_i) begin
      id_q <= id_q + 1'b1;
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                     xing_start;
  logic       [PHASE_W-1:0] phase;
  xing_tag_t                xing_tag;
  logic                     acc_valid;
  logic       [  SEQ_W-1:0] acc_seq;
  logic       [EVENT_W-1:0] acc_event;
  logic                     cfg_commit;
  logic                     cnt_clear;
  run_state_e               run_state;
  reg_req_t                 reg_req;
  reg_rsp_t                 reg_rsp;

  dbk_ctrl u_dut (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .core_rst_async_ni(rst_ni),
      .pclk_i           (pclk_i),
      .presetn_i        (presetn_i),
      .psel_i           (psel_q),
      .penable_i        (penable_q),
      .pwrite_i         (pwrite_q),
      .paddr_i          (paddr_q),
      .pwdata_i         (pwdata_q),
      .pstrb_i          (pstrb_q),
      .pprot_i          ('0),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .bc_strobe_i      (1'b0),
      .orbit_i          (1'b0),
      .l1a_i            (1'b0),
      .ecr_i            (1'b0),
      .busy_i           (1'b0),
      .xing_start_o     (xing_start),
      .phase_o          (phase),
      .xing_tag_o       (xing_tag),
      .acc_valid_o      (acc_valid),
      .acc_seq_o        (acc_seq),
      .acc_event_o      (acc_event),
      .cfg_commit_o     (cfg_commit),
      .cnt_clear_o      (cnt_clear),
      .run_state_o      (run_state),
      .reg_req_o        (reg_req),
      .reg_rsp_i        (reg_rsp)
  );

  // ==========================================================================
  // Register bus slave: answers each request once, with data made from it
  // ==========================================================================
  logic                  slave_busy_q;
  logic [REG_DATA_W-1:0] slave_data_q;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slave_busy_q <= 1'b0;
      slave_data_q <= '0;
    end else if (reg_req.valid) begin
      slave_busy_q <= 1'b1;
      slave_data_q <= reg_req.wdata;
    end else if (slave_busy_q && respond_i) begin
      slave_busy_q <= 1'b0;
    end
  end

`ifdef FV_BRIDGE_READY
  // The slave answers no later than three cycles after the request, as the
  // calibration table does
  localparam int RESPONSE_CYCLES = 3;

  logic [1:0] slave_wait_q;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slave_wait_q <= '0;
    end else if (reg_req.valid) begin
      slave_wait_q <= '0;
    end else if (slave_busy_q && !respond_i) begin
      slave_wait_q <= slave_wait_q + 1'b1;
    end
  end

  always_comb begin
    if (slave_busy_q && (slave_wait_q == 2'(RESPONSE_CYCLES - 1))) begin
      assume (respond_i);
    end
  end
`endif

  always_comb begin
    reg_rsp = '0;
    if (slave_busy_q && respond_i) begin
      reg_rsp.ready = 1'b1;
      reg_rsp.error = slave_data_q[ID_W];
      reg_rsp.rdata = ~slave_data_q;
    end
  end

  // ==========================================================================
  // Reference: issued accesses, bus requests and reset history
  // ==========================================================================
  // Each APB access is issued to the core at most once, as one toggle flip
  logic [ID_W-1:0] issued_id_q = '0;
  logic            issued_q = 1'b0;
  logic [ID_W-1:0] served_id_q = '0;
  logic            served_q = 1'b0;
  logic            serve;
  logic            core_reset_seen_q = 1'b1;

  always_ff @(posedge pclk_i) begin
    if (u_dut.u_apb_slave.capture) begin
      issued_q    <= 1'b1;
      issued_id_q <= pwdata_q[ID_W-1:0];
    end
  end

  assign serve = reg_req.valid || ((u_dut.u_reg_master.state_q == 2'd1)
                                   && u_dut.u_reg_master.refused);

  always_ff @(posedge clk_i) begin
    if (serve) begin
      served_q    <= 1'b1;
      served_id_q <= u_dut.u_reg_master.bus_q.wdata[ID_W-1:0];
    end
  end

  // A core reset at any time since the previous response may turn the
  // response of this access into an error
  always_ff @(posedge pclk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_reset_seen_q <= 1'b1;
    end else if (pready) begin
      core_reset_seen_q <= 1'b0;
    end
  end

`ifdef FV_BRIDGE_READY
  // Core reset history and wait states of the access
  logic              core_reset_hit;
  logic              core_release_hit;
  logic [WAIT_W-1:0] wait_count;

  dbk_apb_access_track #(
      .WAIT_W(WAIT_W)
  ) u_access_track (
      .pclk_i            (pclk_i),
      .prst_ni           (presetn_i),
      .core_rst_async_ni (rst_ni),
      .psel_i            (psel_q),
      .penable_i         (penable_q),
      .pready_i          (pready),
      .core_reset_hit_o  (core_reset_hit),
      .core_release_hit_o(core_release_hit),
      .wait_o            (wait_count)
  );
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (!init_i) begin
      // At most one access in flight on the register bus
      if (reg_req.valid) begin
        assert (!slave_busy_q);
      end

      // An access ends without error within the bound
      cover (pready && presetn_i && !pslverr);

`ifdef FV_BRIDGE_READY
      // Each limit is reached by some access
      cover (psel_q && penable_q && !core_reset_hit && pready
             && (wait_count == WAIT_W'(ACCESS_WAIT_LIMIT)));
      cover (psel_q && penable_q && !core_release_hit && pready
             && (wait_count == WAIT_W'(RESET_WAIT_LIMIT)));

`ifdef FV_BRIDGE_IN_RESET
      // An access with the core in reset throughout ends with an error
      // within RESET_WAIT_LIMIT wait states
      if (psel_q && penable_q && !core_release_hit) begin
        if (!pready) begin
          assert (wait_count < WAIT_W'(RESET_WAIT_LIMIT));
        end else begin
          assert (pslverr);
        end
      end
`else
      // An access without a core reset ends within ACCESS_WAIT_LIMIT wait
      // states
      if (psel_q && penable_q && !core_reset_hit && !pready) begin
        assert (wait_count < WAIT_W'(ACCESS_WAIT_LIMIT));
      end
`endif
`elsif FV_BRIDGE_REQUEST
      // A bus request carries the fields of the latest issued access
      if (serve) begin
        assert (u_dut.u_reg_master.bus_q.wdata[ID_W-1:0] == issued_id_q);
      end
`else
      // A bus request follows an issued access, and never runs one twice
      if (serve) begin
        assert (issued_q);
        assert (!served_q || (served_id_q != issued_id_q));
      end

      // The response belongs to the access it ends
      if (pready && presetn_i) begin
        assert (psel_q && penable_q);
        if (!pslverr) begin
          assert (prdata == (pwrite_q ? '0 : ~pwdata_q));
        end else begin
          assert (pwdata_q[ID_W] || core_reset_seen_q);
          assert (prdata == '0);
        end
      end
`endif
    end
  end

endmodule

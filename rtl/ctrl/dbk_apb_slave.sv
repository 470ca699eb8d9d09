// ============================================================================
// dbk_apb_slave.sv : APB4 half of the register bridge
// ============================================================================

module dbk_apb_slave
  import dbk_pkg::*;
#(
    parameter int GRACE_CYCLES  = 8,
    parameter int SETTLE_CYCLES = 4
) (
    input logic pclk_i,
    input logic prst_ni,
    input logic core_up_i,

    // APB4 pins
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [REG_ADDR_W-1:0] paddr_i,
    input  logic [REG_DATA_W-1:0] pwdata_i,
    input  logic [REG_STRB_W-1:0] pstrb_i,
    output logic [REG_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Crossing to the core half
    output logic                  req_toggle_o,
    output logic                  req_write_o,
    output logic [REG_ADDR_W-1:0] req_addr_o,
    output logic [REG_DATA_W-1:0] req_wdata_o,
    output logic [REG_STRB_W-1:0] req_strb_o,
    input  logic                  ack_toggle_i,
    input  logic                  rsp_error_i,
    input  logic [REG_DATA_W-1:0] rsp_rdata_i
);

  `include "dbk_assert.svh"

  localparam int GRACE_W = $clog2(GRACE_CYCLES + 1);
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic {
    APB_IDLE,
    APB_WAIT
  } apb_state_e;

  apb_state_e                  state_d;
  apb_state_e                  state_q;
  logic                        toggle_d;
  logic                        toggle_q;
  logic                        ack_sync;
  logic                        ack_q;
  logic                        ack_seen_d;
  logic                        ack_seen_q;
  logic       [   GRACE_W-1:0] grace_d;
  logic       [   GRACE_W-1:0] grace_q;
  logic       [  SETTLE_W-1:0] settle_d;
  logic       [  SETTLE_W-1:0] settle_q;
  logic                        pready_d;
  logic                        pready_q;
  logic                        pslverr_d;
  logic                        pslverr_q;
  logic       [REG_DATA_W-1:0] prdata_d;
  logic       [REG_DATA_W-1:0] prdata_q;
  logic                        access;
  logic                        quiet;
  logic                        capture;
  logic                        req_write_q;
  logic       [REG_ADDR_W-1:0] req_addr_q;
  logic       [REG_DATA_W-1:0] req_wdata_q;
  logic       [REG_STRB_W-1:0] req_strb_q;

  // --------------------------------------------------------------------------
  // Acknowledge synchronizer
  // --------------------------------------------------------------------------
  dbk_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (ack_toggle_i),
      .q_o   (ack_sync)
  );

  // The acknowledge takes one flop more than the core reset indication, so a
  // core reset is always seen no later than the acknowledge flip it causes.
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= ack_sync;
    end
  end

  // --------------------------------------------------------------------------
  // Access control
  // --------------------------------------------------------------------------
  assign access = psel_i && penable_i && !pready_q;
  assign quiet  = !core_up_i || (settle_q != '0);

  always_comb begin
    state_d    = state_q;
    toggle_d   = toggle_q;
    ack_seen_d = ack_seen_q;
    grace_d    = grace_q;
    settle_d   = settle_q;
    pready_d   = 1'b0;
    pslverr_d  = 1'b0;
    prdata_d   = prdata_q;
    capture    = 1'b0;

    // Quiet window after a core reset
    if (!core_up_i) begin
      settle_d = SETTLE_W'(SETTLE_CYCLES);
    end else if (settle_q != '0) begin
      settle_d = settle_q - 1'b1;
    end

    // Flips of the acknowledge during the quiet window belong to no access
    if (quiet) begin
      ack_seen_d = ack_q;
    end

    unique case (state_q)
      APB_IDLE: begin
        if (!access) begin
          grace_d = '0;
        end else if (!core_up_i) begin
          // Wait a few cycles before the error, because the core may already
          // be out of reset and its release not yet synchronized.
          if (grace_q == GRACE_W'(GRACE_CYCLES - 1)) begin
            grace_d   = '0;
            pready_d  = 1'b1;
            pslverr_d = 1'b1;
            prdata_d  = '0;
          end else begin
            grace_d = grace_q + 1'b1;
          end
        end else if (settle_q == '0) begin
          grace_d  = '0;
          capture  = 1'b1;
          toggle_d = !toggle_q;
          state_d  = APB_WAIT;
        end
      end

      APB_WAIT: begin
        if (!core_up_i) begin
          pready_d  = 1'b1;
          pslverr_d = 1'b1;
          prdata_d  = '0;
          state_d   = APB_IDLE;
        end else if (ack_q != ack_seen_q) begin
          ack_seen_d = ack_q;
          pready_d   = 1'b1;
          pslverr_d  = rsp_error_i;
          prdata_d   = rsp_rdata_i;
          state_d    = APB_IDLE;
        end
      end

      default: state_d = APB_IDLE;
    endcase
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      state_q    <= APB_IDLE;
      toggle_q   <= 1'b0;
      ack_seen_q <= 1'b0;
      grace_q    <= '0;
      settle_q   <= SETTLE_W'(SETTLE_CYCLES);
      pready_q   <= 1'b0;
      pslverr_q  <= 1'b0;
      prdata_q   <= '0;
    end else begin
      state_q    <= state_d;
      toggle_q   <= toggle_d;
      ack_seen_q <= ack_seen_d;
      grace_q    <= grace_d;
      settle_q   <= settle_d;
      pready_q   <= pready_d;
      pslverr_q  <= pslverr_d;
      prdata_q   <= prdata_d;
    end
  end

  // Request fields, held for the core half until the next access. They are
  // left out of the APB reset, because the core half can still sample them
  // for an issued access before the reset reaches the core side.
  always_ff @(posedge pclk_i) begin
    if (capture) begin
      req_write_q <= pwrite_i;
      req_addr_q  <= {paddr_i[REG_ADDR_W-1:2], 2'b00};
      req_wdata_q <= pwdata_i;
      req_strb_q  <= pwrite_i ? pstrb_i : '0;
    end
  end

  // Bits [1:0] of the byte address select no register
  logic unused_byte_offset;
  assign unused_byte_offset = ^paddr_i[1:0];

  assign req_toggle_o       = toggle_q;
  assign req_write_o        = req_write_q;
  assign req_addr_o         = req_addr_q;
  assign req_wdata_o        = req_wdata_q;
  assign req_strb_o         = req_strb_q;
  assign pready_o           = pready_q;
  assign pslverr_o          = pslverr_q;
  assign prdata_o           = prdata_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(apb_enable_with_select_a, penable_i |-> psel_i, pclk_i, prst_ni)
  `DBK_ASSERT(apb_setup_then_access_a, psel_i && !penable_i |=> psel_i && penable_i, pclk_i,
              prst_ni)
  `DBK_ASSERT(apb_hold_while_waiting_a,
              psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(paddr_i)
              && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i), pclk_i, prst_ni)
  `DBK_ASSERT(apb_ready_in_access_a, pready_o |-> psel_i && penable_i, pclk_i, prst_ni)
  `DBK_ASSERT(apb_ready_one_cycle_a, pready_o |=> !pready_o, pclk_i, prst_ni)
  `DBK_ASSERT(apb_no_data_on_write_or_error_a,
              pready_o && (pwrite_i || pslverr_o) |-> prdata_o == '0, pclk_i, prst_ni)
  `DBK_ASSERT(bridge_ack_only_when_waiting_a,
              !quiet && (ack_q != ack_seen_q) |-> state_q == APB_WAIT, pclk_i, prst_ni)
  `DBK_ASSERT_KNOWN(apb_ready_known_a, pready_o, pclk_i, prst_ni)
  `DBK_ASSERT_KNOWN(apb_error_known_a, pslverr_o, pclk_i, prst_ni)
  `DBK_ASSERT(bridge_response_in_wait_a, pready_d && !pslverr_d |-> (state_q == APB_WAIT), pclk_i,
              prst_ni)

endmodule

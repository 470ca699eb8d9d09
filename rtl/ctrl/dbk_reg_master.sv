// ============================================================================
// dbk_reg_master.sv : core half of the register bridge
// ============================================================================

module dbk_reg_master
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
#(
    parameter int FOLLOW_CYCLES = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       apb_up_i,
    input run_state_e run_state_i,

    // Crossing from the APB half
    input  logic                  req_toggle_i,
    input  logic                  req_write_i,
    input  logic [REG_ADDR_W-1:0] req_addr_i,
    input  logic [REG_DATA_W-1:0] req_wdata_i,
    input  logic [REG_STRB_W-1:0] req_strb_i,
    output logic                  ack_toggle_o,
    output logic                  rsp_error_o,
    output logic [REG_DATA_W-1:0] rsp_rdata_o,

    // Internal register bus
    output reg_req_t reg_req_o,
    input  reg_rsp_t reg_rsp_i
);

  `include "dbk_assert.svh"

  localparam int FOLLOW_W = $clog2(FOLLOW_CYCLES + 1);

  typedef enum logic [1:0] {
    MST_IDLE,
    MST_DECODE,
    MST_WAIT,
    MST_RESPOND
  } mst_state_e;

  mst_state_e                  state_d;
  mst_state_e                  state_q;
  logic                        req_sync;
  logic                        req_q;
  logic                        req_seen_d;
  logic                        req_seen_q;
  logic       [  FOLLOW_W-1:0] follow_d;
  logic       [  FOLLOW_W-1:0] follow_q;
  logic                        quiet;
  logic                        abandon_d;
  logic                        abandon_q;
  logic                        ack_d;
  logic                        ack_q;
  logic                        error_d;
  logic                        error_q;
  logic       [REG_DATA_W-1:0] rdata_d;
  logic       [REG_DATA_W-1:0] rdata_q;
  reg_req_t                    bus_d;
  reg_req_t                    bus_q;
  reg_rsp_t                    rsp_q;
  logic                        mapped;
  logic                        physics;
  logic                        refused;

  // --------------------------------------------------------------------------
  // Request synchronizer
  // --------------------------------------------------------------------------
  dbk_sync #(
      .WIDTH(1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_toggle_i),
      .q_o   (req_sync)
  );

  // The request takes one flop more than the APB reset indication, so an APB
  // reset is always seen no later than the request flip it causes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q <= req_sync;
    end
  end

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  always_comb begin
    mapped = (bus_q.addr <= SPY_END)
        || (bus_q.addr >= LANE_BASE && bus_q.addr <= TAU_PHYS_END)
        || (bus_q.addr >= CAL_BASE && bus_q.addr <= CAL_END)
        || (bus_q.addr >= TRIG_BASE && bus_q.addr <= TRIG_END)
        || (bus_q.addr >= IN_SPY_BASE && bus_q.addr <= IN_SPY_END)
        || (bus_q.addr >= OUT_SPY_BASE && bus_q.addr <= OUT_SPY_END);
    physics = (bus_q.addr >= PHYS_BASE && bus_q.addr <= PHYS_END)
        || (bus_q.addr >= CAL_BASE && bus_q.addr <= CAL_END)
        || (bus_q.addr >= TRIG_BASE && bus_q.addr <= TRIG_END);
    refused = !mapped || (physics && bus_q.write && (run_state_i != RUN_IDLE));
  end

  // --------------------------------------------------------------------------
  // Access sequence
  // --------------------------------------------------------------------------
  assign quiet = !apb_up_i || (follow_q != '0);

  always_comb begin
    state_d     = state_q;
    req_seen_d  = req_seen_q;
    follow_d    = follow_q;
    abandon_d   = abandon_q;
    ack_d       = ack_q;
    error_d     = error_q;
    rdata_d     = rdata_q;
    bus_d       = bus_q;
    bus_d.valid = 1'b0;

    // Quiet window after an APB reset
    if (!apb_up_i) begin
      follow_d = FOLLOW_W'(FOLLOW_CYCLES);
    end else if (follow_q != '0) begin
      follow_d = follow_q - 1'b1;
    end

    // Flips of the request during the quiet window belong to no access
    if (quiet) begin
      req_seen_d = req_q;
    end

    // An access already issued completes, but its response is dropped
    if (!apb_up_i && (state_q != MST_IDLE)) begin
      abandon_d = 1'b1;
    end

    unique case (state_q)
      MST_IDLE: begin
        if (!quiet && (req_q != req_seen_q)) begin
          req_seen_d  = req_q;
          abandon_d   = 1'b0;
          bus_d.write = req_write_i;
          bus_d.addr  = req_addr_i;
          bus_d.wdata = req_wdata_i;
          bus_d.strb  = req_strb_i;
          state_d     = MST_DECODE;
        end
      end

      MST_DECODE: begin
        if (refused) begin
          error_d = 1'b1;
          rdata_d = '0;
          state_d = MST_RESPOND;
        end else begin
          bus_d.valid = 1'b1;
          state_d     = MST_WAIT;
        end
      end

      MST_WAIT: begin
        if (rsp_q.ready) begin
          error_d = rsp_q.error;
          rdata_d = (rsp_q.error || bus_q.write) ? '0 : rsp_q.rdata;
          state_d = MST_RESPOND;
        end
      end

      MST_RESPOND: begin
        if (!abandon_q && apb_up_i) begin
          ack_d = !ack_q;
        end
        state_d = MST_IDLE;
      end

      default: state_d = MST_IDLE;
    endcase
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= MST_IDLE;
      req_seen_q <= 1'b0;
      follow_q   <= FOLLOW_W'(FOLLOW_CYCLES);
      abandon_q  <= 1'b0;
      ack_q      <= 1'b0;
      bus_q      <= '0;
      rsp_q      <= '0;
    end else begin
      state_q    <= state_d;
      req_seen_q <= req_seen_d;
      follow_q   <= follow_d;
      abandon_q  <= abandon_d;
      ack_q      <= ack_d;
      bus_q      <= bus_d;
      rsp_q      <= reg_rsp_i;
    end
  end

  // Response fields, read by the APB half only after an acknowledge flip.
  // They are left out of the core reset, because the APB half can take a
  // response whose flip crossed just before the reset indication.
  always_ff @(posedge clk_i) begin
    error_q <= error_d;
    rdata_q <= rdata_d;
  end

  assign reg_req_o    = bus_q;
  assign ack_toggle_o = ack_q;
  assign rsp_error_o  = error_q;
  assign rsp_rdata_o  = rdata_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(bus_valid_one_cycle_a, bus_q.valid |=> !bus_q.valid, clk_i, rst_ni)
  `DBK_ASSERT(bus_response_when_waiting_a, rsp_q.ready |-> state_q == MST_WAIT, clk_i, rst_ni)
  `DBK_ASSERT(bus_response_not_with_request_a, bus_q.valid |-> !reg_rsp_i.ready, clk_i, rst_ni)
  `DBK_ASSERT(bus_fields_stable_a, state_q == MST_WAIT && !rsp_q.ready |=> $stable(bus_q.addr)
                                   && $stable(bus_q.write) && $stable(bus_q.wdata) && $stable
                                   (bus_q.strb), clk_i, rst_ni)
  `DBK_ASSERT(bridge_ack_once_per_access_a,
              ack_q != $past(ack_q) |-> $past(state_q) == MST_RESPOND, clk_i, rst_ni)
  `DBK_ASSERT(bridge_request_after_flip_a,
              (state_q == MST_IDLE) && (state_d == MST_DECODE) |-> !quiet && (req_q != req_seen_q),
              clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(bus_valid_known_a, bus_q.valid, clk_i, rst_ni)

  `DBK_COVER(bridge_abandoned_c, state_q == MST_RESPOND && abandon_q, clk_i, rst_ni)
  `DBK_COVER(bridge_refused_c, state_q == MST_DECODE && refused, clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_readout_regs.sv : readout registers and status counters
// ============================================================================

module dbk_readout_regs
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  logic     cfg_commit_i,
    input  logic     cnt_clear_i,

    input logic                    drop_i,
    input logic                    event_done_i,
    input logic [DERAND_CNT_W-1:0] free_slots_i,
    input logic                    busy_i,

    output logic [   SEQ_W-1:0] l1_latency_o,
    output logic [WINDOW_W-1:0] pre_o,
    output logic [WINDOW_W-1:0] post_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int BUSY_BIT       = 5;
  localparam int WINDOW_FIELD_W = 2 * WINDOW_W;
  // verilog_format: on

  addr_t addr;
  logic  in_range;

  assign addr = {reg_req_i.addr[REG_ADDR_W-1:2], 2'b00};
  assign in_range = ((addr >= RO_BASE) && (addr <= RO_END)) ||
                    ((addr >= RO_PHYS_BASE) && (addr <= RO_PHYS_END));

  // --------------------------------------------------------------------------
  // Shadow and active registers
  // --------------------------------------------------------------------------
  logic [         SEQ_W-1:0] l1_shadow_q;
  logic [         SEQ_W-1:0] l1_active_q;
  logic [WINDOW_FIELD_W-1:0] window_shadow_q;
  logic [WINDOW_FIELD_W-1:0] window_active_q;
  logic [         SEQ_W-1:0] l1_merged;
  logic [WINDOW_FIELD_W-1:0] window_merged;
  logic [    REG_DATA_W-1:0] strobe_mask;
  logic                      l1_legal;
  logic                      window_legal;

  function automatic logic [REG_DATA_W-1:0] merge(input logic [REG_DATA_W-1:0] old,
                                                  input logic [REG_DATA_W-1:0] data,
                                                  input logic [REG_DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  assign strobe_mask = expand_strobe(reg_req_i.strb);
  assign l1_merged = SEQ_W'(merge(REG_DATA_W'(l1_shadow_q), reg_req_i.wdata, strobe_mask));
  assign window_merged = WINDOW_FIELD_W'(merge(
      REG_DATA_W'(window_shadow_q), reg_req_i.wdata, strobe_mask
  ));

  assign l1_legal = (l1_merged >= SEQ_W'(L1_LATENCY_MIN)) && (l1_merged <= SEQ_W'(L1_LATENCY_MAX));
  assign window_legal = ({1'b0, window_merged[WINDOW_W-1:0]} +
                         {1'b0, window_merged[WINDOW_FIELD_W-1:WINDOW_W]}) <=
                        (WINDOW_W + 1)'(MAX_WINDOW_SPAN);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic [REG_DATA_W-1:0] lost_count_q;
  logic [REG_DATA_W-1:0] event_count_q;

  // A clear wins over a count in the same cycle, as for the lane counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q  <= '0;
      event_count_q <= '0;
    end else begin
      if (cnt_clear_i) begin
        lost_count_q  <= '0;
        event_count_q <= '0;
      end else begin
        if (drop_i && (lost_count_q != '1)) begin
          lost_count_q <= lost_count_q + 1'b1;
        end
        if (event_done_i && (event_count_q != '1)) begin
          event_count_q <= event_count_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Access and response
  // --------------------------------------------------------------------------
  reg_rsp_t rsp_q;
  logic     access;
  logic     write_l1;
  logic     write_window;

  assign access       = reg_req_i.valid && in_range;
  assign write_l1     = access && reg_req_i.write && (addr == L1_LATENCY_ADDR) && l1_legal;
  assign write_window = access && reg_req_i.write && (addr == READOUT_WINDOW_ADDR) && window_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_shadow_q     <= SEQ_W'(L1_LATENCY_RESET);
      l1_active_q     <= SEQ_W'(L1_LATENCY_RESET);
      window_shadow_q <= '0;
      window_active_q <= '0;
    end else begin
      // A write in the commit cycle is not part of that commit
      if (cfg_commit_i) begin
        l1_active_q     <= l1_shadow_q;
        window_active_q <= window_shadow_q;
      end
      if (write_l1) begin
        l1_shadow_q <= l1_merged;
      end
      if (write_window) begin
        window_shadow_q <= window_merged;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (access) begin
        rsp_q.ready <= 1'b1;
        if (reg_req_i.write) begin
          rsp_q.error <= !(write_l1 || write_window);
        end else begin
          unique case (addr)
            RO_STATUS_ADDR: begin
              rsp_q.rdata[DERAND_CNT_W-1:0] <= free_slots_i;
              rsp_q.rdata[BUSY_BIT]         <= busy_i;
            end
            RO_LOST_ADDR:        rsp_q.rdata <= lost_count_q;
            RO_EVENTS_ADDR:      rsp_q.rdata <= event_count_q;
            L1_LATENCY_ADDR:     rsp_q.rdata <= REG_DATA_W'(l1_shadow_q);
            READOUT_WINDOW_ADDR: rsp_q.rdata <= REG_DATA_W'(window_shadow_q);
            default:             rsp_q.error <= 1'b1;
          endcase
        end
      end
    end
  end

  assign reg_rsp_o    = rsp_q;
  assign l1_latency_o = l1_active_q;
  assign pre_o        = window_active_q[WINDOW_W-1:0];
  assign post_o       = window_active_q[WINDOW_FIELD_W-1:WINDOW_W];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // One cycle per response, quiet otherwise
  `DBK_ASSERT(rsp_one_cycle_a, rsp_q.ready |=> !rsp_q.ready || $past(access), clk_i, rst_ni)
  `DBK_ASSERT(rsp_quiet_a, !rsp_q.ready |-> (rsp_q.error == 1'b0) && (rsp_q.rdata == '0), clk_i,
              rst_ni)

  // Only legal values are held
  `DBK_ASSERT(l1_in_range_a,
              (l1_shadow_q >= SEQ_W'(L1_LATENCY_MIN)) && (l1_shadow_q <= SEQ_W'(L1_LATENCY_MAX)),
              clk_i, rst_ni)
  `DBK_ASSERT(window_in_range_a,
              {1'b0, pre_o} + {1'b0, post_o} <= (WINDOW_W + 1)'(MAX_WINDOW_SPAN), clk_i, rst_ni)

endmodule

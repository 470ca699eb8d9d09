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
`ifndef SYNTHESIS
  // Reference register map, decoded from the byte address as the map lists it
  logic                          sva_hit;
  logic                          sva_write;
  logic                          sva_write_l1;
  logic                          sva_write_window;
  logic     [         SEQ_W-1:0] sva_l1_written;
  logic     [WINDOW_FIELD_W-1:0] sva_window_written;
  logic                          sva_l1_legal;
  logic                          sva_window_legal;
  logic     [    REG_DATA_W-1:0] sva_lost_q;
  logic     [    REG_DATA_W-1:0] sva_events_q;
  logic     [         SEQ_W-1:0] sva_l1_q;
  logic     [         SEQ_W-1:0] sva_l1_active_q;
  logic     [WINDOW_FIELD_W-1:0] sva_window_q;
  logic     [WINDOW_FIELD_W-1:0] sva_window_active_q;
  logic                          sva_refused_q;
  reg_rsp_t                      sva_rsp;
  reg_rsp_t                      sva_rsp_q;

  function automatic logic same_word(input addr_t byte_addr, input addr_t reg_addr);
    return (byte_addr >> 2) == (reg_addr >> 2);
  endfunction

  assign sva_hit = reg_req_i.valid &&
      (reg_req_i.addr inside {[RO_BASE : RO_END], [RO_PHYS_BASE : RO_PHYS_END]});

  // Written value, byte by byte
  function automatic logic [REG_DATA_W-1:0] written(input logic [REG_DATA_W-1:0] old,
                                                    input logic [REG_DATA_W-1:0] data,
                                                    input logic [REG_STRB_W-1:0] strb);
    written = old;
    for (int b = 0; b < REG_STRB_W; b++) begin
      if (strb[b]) begin
        written[b*BYTE_W+:BYTE_W] = data[b*BYTE_W+:BYTE_W];
      end
    end
  endfunction

  assign sva_l1_written = SEQ_W'(written(REG_DATA_W'(sva_l1_q), reg_req_i.wdata, reg_req_i.strb));
  assign sva_window_written = WINDOW_FIELD_W'(written(
      REG_DATA_W'(sva_window_q), reg_req_i.wdata, reg_req_i.strb
  ));

  assign sva_l1_legal = int'(sva_l1_written) inside {[L1_LATENCY_MIN : L1_LATENCY_MAX]};
  assign sva_window_legal = int'(sva_window_written[WINDOW_W-1:0]) +
      int'(sva_window_written[WINDOW_FIELD_W-1:WINDOW_W]) <= MAX_WINDOW_SPAN;

  assign sva_write = sva_hit && reg_req_i.write;
  assign sva_write_l1 = sva_write && same_word(reg_req_i.addr, L1_LATENCY_ADDR);
  assign sva_write_window = sva_write && same_word(reg_req_i.addr, READOUT_WINDOW_ADDR);

  // Expected response
  always_comb begin
    sva_rsp       = '0;
    sva_rsp.ready = sva_hit;
    sva_rsp.error = sva_hit;
    if (sva_write_l1) begin
      sva_rsp.error = !sva_l1_legal;
    end else if (sva_write_window) begin
      sva_rsp.error = !sva_window_legal;
    end else if (sva_hit && !reg_req_i.write) begin
      sva_rsp.error = 1'b0;
      if (same_word(reg_req_i.addr, RO_STATUS_ADDR)) begin
        sva_rsp.rdata = REG_DATA_W'({busy_i, free_slots_i});
      end else if (same_word(reg_req_i.addr, RO_LOST_ADDR)) begin
        sva_rsp.rdata = sva_lost_q;
      end else if (same_word(reg_req_i.addr, RO_EVENTS_ADDR)) begin
        sva_rsp.rdata = sva_events_q;
      end else if (same_word(reg_req_i.addr, L1_LATENCY_ADDR)) begin
        sva_rsp.rdata = REG_DATA_W'(sva_l1_q);
      end else if (same_word(reg_req_i.addr, READOUT_WINDOW_ADDR)) begin
        sva_rsp.rdata = REG_DATA_W'(sva_window_q);
      end else begin
        sva_rsp.error = 1'b1;
      end
    end
  end

  // Reference registers and counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_lost_q          <= '0;
      sva_events_q        <= '0;
      sva_l1_q            <= SEQ_W'(L1_LATENCY_RESET);
      sva_l1_active_q     <= SEQ_W'(L1_LATENCY_RESET);
      sva_window_q        <= '0;
      sva_window_active_q <= '0;
      sva_refused_q       <= 1'b0;
      sva_rsp_q           <= '0;
    end else begin
      sva_lost_q <= cnt_clear_i ? '0 : sva_lost_q + REG_DATA_W'(drop_i && (sva_lost_q != '1));
      sva_events_q <= cnt_clear_i ? '0 :
          sva_events_q + REG_DATA_W'(event_done_i && (sva_events_q != '1));
      if (cfg_commit_i) begin
        sva_l1_active_q     <= sva_l1_q;
        sva_window_active_q <= sva_window_q;
      end
      if (sva_write_l1 && sva_l1_legal) begin
        sva_l1_q <= sva_l1_written;
      end
      if (sva_write_window && sva_window_legal) begin
        sva_window_q <= sva_window_written;
      end
      sva_refused_q <= sva_write && sva_rsp.error;
      sva_rsp_q     <= sva_rsp;
    end
  end

  // Each response answers the request of the cycle before
  `DBK_ASSERT(rsp_answers_request_a, reg_rsp_o.ready == sva_rsp_q.ready, clk_i, rst_ni)
  `DBK_ASSERT(rsp_matches_map_a,
              (reg_rsp_o.error == sva_rsp_q.error) && (reg_rsp_o.rdata == sva_rsp_q.rdata), clk_i,
              rst_ni)

  // A refused write changes nothing
  `DBK_ASSERT(refused_write_kept_a, sva_refused_q |-> $stable({l1_shadow_q, window_shadow_q}),
              clk_i, rst_ni)

  // Shadow and active registers follow legal writes and commits
  `DBK_ASSERT(
      config_matches_map_a,
      {l1_shadow_q, window_shadow_q, l1_latency_o, post_o, pre_o} == {sva_l1_q, sva_window_q, sva_l1_active_q, sva_window_active_q},
      clk_i, rst_ni)
`endif

endmodule

// ============================================================================
// dbk_readout_regs_chk.sv : readout registers against the register map
// ============================================================================

module dbk_readout_regs_chk
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_readout_pkg::*;
#(
    parameter int WINDOW_FIELD_W = 2 * WINDOW_W
) (
    input logic clk_i,
    input logic rst_ni,

    input reg_req_t reg_req_i,
    input reg_rsp_t reg_rsp_i,
    input logic     cfg_commit_i,
    input logic     cnt_clear_i,

    input logic                    drop_i,
    input logic                    event_done_i,
    input logic [DERAND_CNT_W-1:0] free_slots_i,
    input logic                    busy_i,

    input logic [         SEQ_W-1:0] l1_shadow_i,
    input logic [WINDOW_FIELD_W-1:0] window_shadow_i,
    input logic [         SEQ_W-1:0] l1_latency_i,
    input logic [      WINDOW_W-1:0] pre_i,
    input logic [      WINDOW_W-1:0] post_i
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Register map, decoded from the byte address
  // --------------------------------------------------------------------------
  logic                          hit;
  logic                          write;
  logic                          write_l1;
  logic                          write_window;
  logic     [         SEQ_W-1:0] l1_written;
  logic     [WINDOW_FIELD_W-1:0] window_written;
  logic                          l1_legal;
  logic                          window_legal;
  logic     [    REG_DATA_W-1:0] lost_q;
  logic     [    REG_DATA_W-1:0] events_q;
  logic     [         SEQ_W-1:0] l1_q;
  logic     [         SEQ_W-1:0] l1_active_q;
  logic     [WINDOW_FIELD_W-1:0] window_q;
  logic     [WINDOW_FIELD_W-1:0] window_active_q;
  logic                          refused_q;
  reg_rsp_t                      rsp;
  reg_rsp_t                      rsp_q;

  function automatic logic same_word(input addr_t byte_addr, input addr_t reg_addr);
    return (byte_addr >> 2) == (reg_addr >> 2);
  endfunction

  assign hit = reg_req_i.valid &&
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

  assign l1_written = SEQ_W'(written(REG_DATA_W'(l1_q), reg_req_i.wdata, reg_req_i.strb));
  assign window_written = WINDOW_FIELD_W'(written(
      REG_DATA_W'(window_q), reg_req_i.wdata, reg_req_i.strb
  ));

  assign l1_legal = int'(l1_written) inside {[L1_LATENCY_MIN : L1_LATENCY_MAX]};
  assign window_legal = int'(window_written[WINDOW_W-1:0]) +
      int'(window_written[WINDOW_FIELD_W-1:WINDOW_W]) <= MAX_WINDOW_SPAN;

  assign write = hit && reg_req_i.write;
  assign write_l1 = write && same_word(reg_req_i.addr, L1_LATENCY_ADDR);
  assign write_window = write && same_word(reg_req_i.addr, READOUT_WINDOW_ADDR);

  // Expected response
  always_comb begin
    rsp       = '0;
    rsp.ready = hit;
    rsp.error = hit;
    if (write_l1) begin
      rsp.error = !l1_legal;
    end else if (write_window) begin
      rsp.error = !window_legal;
    end else if (hit && !reg_req_i.write) begin
      rsp.error = 1'b0;
      if (same_word(reg_req_i.addr, RO_STATUS_ADDR)) begin
        rsp.rdata = REG_DATA_W'({busy_i, free_slots_i});
      end else if (same_word(reg_req_i.addr, RO_LOST_ADDR)) begin
        rsp.rdata = lost_q;
      end else if (same_word(reg_req_i.addr, RO_EVENTS_ADDR)) begin
        rsp.rdata = events_q;
      end else if (same_word(reg_req_i.addr, L1_LATENCY_ADDR)) begin
        rsp.rdata = REG_DATA_W'(l1_q);
      end else if (same_word(reg_req_i.addr, READOUT_WINDOW_ADDR)) begin
        rsp.rdata = REG_DATA_W'(window_q);
      end else begin
        rsp.error = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers and counters of the map
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q          <= '0;
      events_q        <= '0;
      l1_q            <= SEQ_W'(L1_LATENCY_RESET);
      l1_active_q     <= SEQ_W'(L1_LATENCY_RESET);
      window_q        <= '0;
      window_active_q <= '0;
      refused_q       <= 1'b0;
      rsp_q           <= '0;
    end else begin
      lost_q   <= cnt_clear_i ? '0 : lost_q + REG_DATA_W'(drop_i && (lost_q != '1));
      events_q <= cnt_clear_i ? '0 : events_q + REG_DATA_W'(event_done_i && (events_q != '1));
      if (cfg_commit_i) begin
        l1_active_q     <= l1_q;
        window_active_q <= window_q;
      end
      if (write_l1 && l1_legal) begin
        l1_q <= l1_written;
      end
      if (write_window && window_legal) begin
        window_q <= window_written;
      end
      refused_q <= write && rsp.error;
      rsp_q     <= rsp;
    end
  end

  // Each response answers the request of the cycle before
  `DBK_ASSERT(rsp_answers_request_a, reg_rsp_i.ready == rsp_q.ready, clk_i, rst_ni)
  `DBK_ASSERT(rsp_matches_map_a,
              (reg_rsp_i.error == rsp_q.error) && (reg_rsp_i.rdata == rsp_q.rdata), clk_i, rst_ni)

  // A refused write changes nothing
  `DBK_ASSERT(refused_write_kept_a, refused_q |-> $stable({l1_shadow_i, window_shadow_i}), clk_i,
              rst_ni)

  // Shadow and active registers follow legal writes and commits
  `DBK_ASSERT(
      config_matches_map_a,
      {l1_shadow_i, window_shadow_i, l1_latency_i, post_i, pre_i} == {l1_q, window_q, l1_active_q, window_active_q},
      clk_i, rst_ni)

endmodule

bind dbk_readout_regs dbk_readout_regs_chk #(
    .WINDOW_FIELD_W(WINDOW_FIELD_W)
) u_readout_regs_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reg_req_i      (reg_req_i),
    .reg_rsp_i      (reg_rsp_o),
    .cfg_commit_i   (cfg_commit_i),
    .cnt_clear_i    (cnt_clear_i),
    .drop_i         (drop_i),
    .event_done_i   (event_done_i),
    .free_slots_i   (free_slots_i),
    .busy_i         (busy_i),
    .l1_shadow_i    (l1_shadow_q),
    .window_shadow_i(window_shadow_q),
    .l1_latency_i   (l1_latency_o),
    .pre_i          (pre_o),
    .post_i         (post_o)
);

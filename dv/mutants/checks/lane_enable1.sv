// ============================================================================
// lane_enable1.sv : LANE_ENABLE1 reaches the lanes above 31
// ============================================================================

module lane_enable1_check (
    input logic clk_i
);

  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_link_pkg::*;

  localparam int HIGH_LANES = NUM_LANES - REG_DATA_W;
  localparam int QUIET_CYCLES = 3;

  (* anyseq *) logic                 rst_ni;
  (* anyseq *) logic                 cfg_commit;
  (* anyseq *) reg_req_t             request;
  (* anyseq *) lane_state_e          lane_state   [NUM_LANES];
  (* anyseq *) lane_counters_t       lane_counters[NUM_LANES];
  reg_rsp_t                          response;
  logic              [LATENCY_W-1:0] align_latency;
  lane_mask_t                        lane_enable;
  logic              [  LIMIT_W-1:0] lock_good;
  logic              [  LIMIT_W-1:0] lock_bad;
  logic              [  LIMIT_W-1:0] bcn_limit;

  dbk_link_rx_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_commit_i   (cfg_commit),
      .reg_req_i      (request),
      .reg_rsp_o      (response),
      .lane_state_i   (lane_state),
      .lane_counters_i(lane_counters),
      .align_latency_o(align_latency),
      .lane_enable_o  (lane_enable),
      .lock_good_o    (lock_good),
      .lock_bad_o     (lock_bad),
      .bcn_limit_o    (bcn_limit)
  );

  // --------------------------------------------------------------------------
  // Register bus: a request is one cycle, then held while it is served
  // --------------------------------------------------------------------------
  logic                    first_q = 1'b1;
  reg_req_t                request_q;
  logic [QUIET_CYCLES-1:0] recent_q;

  always_ff @(posedge clk_i) begin
    first_q   <= 1'b0;
    request_q <= request;
    recent_q  <= {recent_q[QUIET_CYCLES-2:0], request.valid};
  end

  // --------------------------------------------------------------------------
  // Expected shadow and active LANE_ENABLE1 bits
  // --------------------------------------------------------------------------
  logic [HIGH_LANES-1:0] shadow_q;
  logic [HIGH_LANES-1:0] active_q;
  logic                  enable_write;

  assign enable_write = request_q.valid && request_q.write && request_q.strb[0] &&
      ({request_q.addr[REG_ADDR_W-1:2], 2'b00} == LANE_ENABLE1_ADDR);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q <= '1;
      active_q <= '1;
    end else begin
      if (enable_write) shadow_q <= request_q.wdata[HIGH_LANES-1:0];
      if (cfg_commit) active_q <= shadow_q;
    end
  end

  // A commit is kept clear of writes so that the check needs no rule for
  // a write that meets the copy
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!rst_ni) assume (!request.valid);
    if (request_q.valid) assume (!request.valid && request.write == request_q.write &&
                                 request.addr == request_q.addr &&
                                 request.wdata == request_q.wdata &&
                                 request.strb == request_q.strb);
    if (cfg_commit) assume (recent_q == '0 && !request.valid);
    if (!first_q && rst_ni) assert (lane_enable[NUM_LANES-1:REG_DATA_W] == active_q);
  end

endmodule

// ============================================================================
// dbk_link_rx_regs.sv : lane registers and link physics scalars
// ============================================================================

module dbk_link_rx_regs
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_link_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cfg_commit_i,
    input  reg_req_t                       reg_req_i,
    output reg_rsp_t                       reg_rsp_o,
    input  lane_state_e                    lane_state_i   [NUM_LANES],
    input  lane_counters_t                 lane_counters_i[NUM_LANES],
    output logic           [LATENCY_W-1:0] align_latency_o,
    output lane_mask_t                     lane_enable_o,
    output logic           [  LIMIT_W-1:0] lock_good_o,
    output logic           [  LIMIT_W-1:0] lock_bad_o,
    output logic           [  LIMIT_W-1:0] bcn_limit_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // verilog_format: off
  localparam int BYTE_OFS_W    = $clog2(REG_STRB_W);
  localparam int LANE_OFS_W    = $clog2(int'(LANE_STRIDE));
  localparam int LANE_SEL_W    = $clog2(int'(LANE_END) - int'(LANE_BASE) + 1) - LANE_OFS_W;
  localparam int WORD_SEL_W    = LANE_OFS_W - BYTE_OFS_W;
  localparam int PHYS_SEL_W    = $clog2(int'(LINK_PHYS_END) - int'(LINK_PHYS_BASE) + 1) - BYTE_OFS_W;
  localparam int LANE_IDX_W    = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int LANE_REGS     = 6;
  localparam int ENABLE0_LANES = (NUM_LANES < REG_DATA_W) ? NUM_LANES : REG_DATA_W;
  localparam int ENABLE1_LANES = NUM_LANES - ENABLE0_LANES;
  // verilog_format: on

  // Word offsets from the first link physics register
  typedef enum logic [2:0] {
    PHYS_ALIGN_LATENCY = 3'((ALIGN_LATENCY_ADDR - LINK_PHYS_BASE) >> BYTE_OFS_W),
    PHYS_LANE_ENABLE0  = 3'((LANE_ENABLE0_ADDR - LINK_PHYS_BASE) >> BYTE_OFS_W),
    PHYS_LANE_ENABLE1  = 3'((LANE_ENABLE1_ADDR - LINK_PHYS_BASE) >> BYTE_OFS_W),
    PHYS_LOCK_GOOD     = 3'((LOCK_GOOD_ADDR - LINK_PHYS_BASE) >> BYTE_OFS_W),
    PHYS_LOCK_BAD      = 3'((LOCK_BAD_ADDR - LINK_PHYS_BASE) >> BYTE_OFS_W),
    PHYS_BCN_ERR_LIMIT = 3'((BCN_ERR_LIMIT_ADDR - LINK_PHYS_BASE) >> BYTE_OFS_W)
  } phys_sel_e;

  addr_t                  word_addr;
  logic                   in_lane_range;
  logic                   in_phys_range;
  logic  [LANE_SEL_W-1:0] lane_sel;
  logic  [WORD_SEL_W-1:0] lane_word_sel;
  logic  [PHYS_SEL_W-1:0] phys_word_sel;

  assign word_addr     = {reg_req_i.addr[ADDR_W-1:BYTE_OFS_W], BYTE_OFS_W'(0)};
  assign in_lane_range = (word_addr >= LANE_BASE) && (word_addr <= LANE_END);
  assign in_phys_range = (word_addr >= LINK_PHYS_BASE) && (word_addr <= LINK_PHYS_END);
  assign lane_sel      = word_addr[LANE_OFS_W+:LANE_SEL_W];
  assign lane_word_sel = word_addr[BYTE_OFS_W+:WORD_SEL_W];
  assign phys_word_sel = word_addr[BYTE_OFS_W+:PHYS_SEL_W];

  // ==========================================================================
  // Request stage
  // ==========================================================================
  logic                       pending_q;
  logic                       decode_err_q;
  logic                       is_lane_q;
  logic      [LANE_IDX_W-1:0] lane_q;
  logic      [WORD_SEL_W-1:0] lane_word_q;
  phys_sel_e                  phys_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      decode_err_q <= 1'b0;
      is_lane_q    <= 1'b0;
      lane_q       <= '0;
      lane_word_q  <= '0;
      phys_q       <= PHYS_ALIGN_LATENCY;
    end else begin
      pending_q <= reg_req_i.valid && (in_lane_range || in_phys_range);
      if (reg_req_i.valid) begin
        is_lane_q   <= in_lane_range;
        lane_q      <= lane_sel[LANE_IDX_W-1:0];
        lane_word_q <= lane_word_sel;
        phys_q      <= phys_sel_e'(phys_word_sel[$bits(phys_sel_e)-1:0]);
        if (in_lane_range) begin
          decode_err_q <= reg_req_i.write || (int'(lane_sel) >= NUM_LANES) ||
                          (int'(lane_word_sel) >= LANE_REGS);
        end else begin
          decode_err_q <= (int'(phys_word_sel) > int'(PHYS_BCN_ERR_LIMIT));
        end
      end
    end
  end

  // ==========================================================================
  // Physics scalars
  // ==========================================================================
  logic       [ LATENCY_W-1:0] align_latency_q;
  lane_mask_t                  lane_enable_q;
  logic       [   LIMIT_W-1:0] lock_good_q;
  logic       [   LIMIT_W-1:0] lock_bad_q;
  logic       [   LIMIT_W-1:0] bcn_limit_q;

  logic       [ LATENCY_W-1:0] align_latency_active_q;
  lane_mask_t                  lane_enable_active_q;
  logic       [   LIMIT_W-1:0] lock_good_active_q;
  logic       [   LIMIT_W-1:0] lock_bad_active_q;
  logic       [   LIMIT_W-1:0] bcn_limit_active_q;

  logic       [REG_DATA_W-1:0] phys_value;
  logic       [REG_DATA_W-1:0] strobe_mask;
  logic       [REG_DATA_W-1:0] merged;
  logic                        range_err;
  logic                        write_ok;

  always_comb begin
    phys_value = '0;
    unique case (phys_q)
      PHYS_ALIGN_LATENCY: phys_value = REG_DATA_W'(align_latency_q);
      PHYS_LANE_ENABLE0:  phys_value = REG_DATA_W'(lane_enable_q[ENABLE0_LANES-1:0]);
      PHYS_LANE_ENABLE1: begin
        if (ENABLE1_LANES > 0) begin
          phys_value = REG_DATA_W'(lane_enable_q >> ENABLE0_LANES);
        end
      end
      PHYS_LOCK_GOOD:     phys_value = REG_DATA_W'(lock_good_q);
      PHYS_LOCK_BAD:      phys_value = REG_DATA_W'(lock_bad_q);
      PHYS_BCN_ERR_LIMIT: phys_value = REG_DATA_W'(bcn_limit_q);
      default:            phys_value = '0;
    endcase
  end

  assign strobe_mask = expand_strobe(reg_req_i.strb);
  assign merged = (phys_value & ~strobe_mask) | (reg_req_i.wdata & strobe_mask);

  always_comb begin
    unique case (phys_q)
      PHYS_ALIGN_LATENCY:
      range_err = (int'(merged[LATENCY_W-1:0]) < ALIGN_LATENCY_MIN) ||
                  (int'(merged[LATENCY_W-1:0]) > ALIGN_LATENCY_MAX);
      PHYS_LOCK_GOOD, PHYS_LOCK_BAD, PHYS_BCN_ERR_LIMIT: range_err = (merged[LIMIT_W-1:0] == '0);
      default: range_err = 1'b0;
    endcase
  end

  assign write_ok = pending_q && !decode_err_q && !is_lane_q && reg_req_i.write && !range_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_latency_q <= LATENCY_W'(ALIGN_LATENCY_RESET);
      lane_enable_q   <= '1;
      lock_good_q     <= LIMIT_W'(LOCK_GOOD_RESET);
      lock_bad_q      <= LIMIT_W'(LOCK_BAD_RESET);
      bcn_limit_q     <= LIMIT_W'(BCN_ERR_LIMIT_RESET);
    end else if (write_ok) begin
      unique case (phys_q)
        PHYS_ALIGN_LATENCY: align_latency_q <= merged[LATENCY_W-1:0];
        PHYS_LANE_ENABLE0:  lane_enable_q[ENABLE0_LANES-1:0] <= merged[ENABLE0_LANES-1:0];
        PHYS_LANE_ENABLE1: begin
          for (int l = ENABLE0_LANES; l < NUM_LANES; l++) begin
            lane_enable_q[l] <= merged[l-ENABLE0_LANES];
          end
        end
        PHYS_LOCK_GOOD:     lock_good_q <= merged[LIMIT_W-1:0];
        PHYS_LOCK_BAD:      lock_bad_q <= merged[LIMIT_W-1:0];
        PHYS_BCN_ERR_LIMIT: bcn_limit_q <= merged[LIMIT_W-1:0];
        default:            ;
      endcase
    end
  end

  // A write answered in the commit cycle is not part of that copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_latency_active_q <= LATENCY_W'(ALIGN_LATENCY_RESET);
      lane_enable_active_q   <= '1;
      lock_good_active_q     <= LIMIT_W'(LOCK_GOOD_RESET);
      lock_bad_active_q      <= LIMIT_W'(LOCK_BAD_RESET);
      bcn_limit_active_q     <= LIMIT_W'(BCN_ERR_LIMIT_RESET);
    end else if (cfg_commit_i) begin
      align_latency_active_q <= align_latency_q;
      lane_enable_active_q   <= lane_enable_q;
      lock_good_active_q     <= lock_good_q;
      lock_bad_active_q      <= lock_bad_q;
      bcn_limit_active_q     <= bcn_limit_q;
    end
  end

  assign align_latency_o = align_latency_active_q;
  assign lane_enable_o   = lane_enable_active_q;
  assign lock_good_o     = lock_good_active_q;
  assign lock_bad_o      = lock_bad_active_q;
  assign bcn_limit_o     = bcn_limit_active_q;

  // ==========================================================================
  // Lane registers
  // ==========================================================================
  lane_state_e                     sel_state;
  lane_counters_t                  sel_counters;
  addr_t                           lane_offset;
  logic           [REG_DATA_W-1:0] lane_value;

  assign sel_state    = lane_state_i[lane_q];
  assign sel_counters = lane_counters_i[lane_q];
  assign lane_offset  = addr_t'({lane_word_q, BYTE_OFS_W'(0)});

  always_comb begin
    unique case (lane_offset)
      LANE_STATUS_OFS:   lane_value = REG_DATA_W'(sel_state);
      LANE_CRC_OFS:      lane_value = REG_DATA_W'(sel_counters.crc);
      LANE_MARKER_OFS:   lane_value = REG_DATA_W'(sel_counters.marker);
      LANE_BCN_OFS:      lane_value = REG_DATA_W'(sel_counters.bcn);
      LANE_ALIGN_OFS:    lane_value = REG_DATA_W'(sel_counters.align);
      LANE_UNLOCKED_OFS: lane_value = REG_DATA_W'(sel_counters.unlocked);
      default:           lane_value = '0;
    endcase
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  reg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (pending_q) begin
        rsp_q.ready <= 1'b1;
        rsp_q.error <= decode_err_q || (!is_lane_q && reg_req_i.write && range_err);
        if (!decode_err_q && !reg_req_i.write) begin
          rsp_q.rdata <= is_lane_q ? lane_value : phys_value;
        end
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT(one_request_at_a_time_a, pending_q |-> !reg_req_i.valid, clk_i, rst_ni)
  `DBK_ASSERT(request_stable_a, pending_q |-> $stable({reg_req_i.write, reg_req_i.addr,
                                                       reg_req_i.wdata, reg_req_i.strb}), clk_i,
              rst_ni)
  `DBK_ASSERT(response_is_pulse_a, rsp_q.ready |=> !rsp_q.ready, clk_i, rst_ni)
  `DBK_ASSERT(idle_response_zero_a, !rsp_q.ready |-> (rsp_q == '0), clk_i, rst_ni)

  logic active_latency_legal;

  assign active_latency_legal = (int'(align_latency_active_q) >= ALIGN_LATENCY_MIN) &&
                                (int'(align_latency_active_q) <= ALIGN_LATENCY_MAX);

  `DBK_ASSERT(active_latency_range_a, active_latency_legal, clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_esums_regs.sv : HT threshold and trigonometric table registers
// ============================================================================

module dbk_esums_regs
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
#(
    localparam int HT_THRESHOLD_W = 18
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      cfg_commit_i,
    input  reg_req_t                                  reg_req_i,
    output reg_rsp_t                                  reg_rsp_o,
    output logic     [HT_THRESHOLD_W-1:0]             ht_threshold_o,
    output logic     [      CORE_PHI-1:0][TRIG_W-1:0] cos_o,
    output logic     [      CORE_PHI-1:0][TRIG_W-1:0] sin_o
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam int    BYTE_W       = 8;
  localparam int    WORD_LSB     = 2;
  localparam int    TRIG_SIN_BIT = 2;
  localparam int    TRIG_COL_LSB = 3;
  localparam int    TRIG_COL_W   = 5;
  localparam addr_t HT_RANGE_END = HT_THRESHOLD_ADDR + 20'h3F;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Request capture
  // --------------------------------------------------------------------------
  logic                      ht_hit;
  logic                      trig_hit;
  logic [    TRIG_COL_W-1:0] column;
  logic [HT_THRESHOLD_W-1:0] bitmask;

  logic                      req_valid_q;
  logic                      req_write_q;
  logic                      req_error_q;
  logic                      req_ht_q;
  logic                      req_sin_q;
  logic [    TRIG_COL_W-1:0] req_column_q;
  logic [HT_THRESHOLD_W-1:0] req_wdata_q;
  logic [HT_THRESHOLD_W-1:0] req_bitmask_q;

  assign ht_hit   = reg_req_i.valid && reg_req_i.addr >= HT_THRESHOLD_ADDR &&
                    reg_req_i.addr <= HT_RANGE_END;
  assign trig_hit = reg_req_i.valid && reg_req_i.addr >= TRIG_BASE && reg_req_i.addr <= TRIG_END;
  assign column = reg_req_i.addr[TRIG_COL_LSB+:TRIG_COL_W];

  always_comb begin
    for (int b = 0; b < HT_THRESHOLD_W; b++) begin
      bitmask[b] = reg_req_i.strb[b/BYTE_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= ht_hit || trig_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ht_hit || trig_hit) begin
      req_write_q   <= reg_req_i.write;
      req_ht_q      <= ht_hit;
      req_sin_q     <= reg_req_i.addr[TRIG_SIN_BIT];
      req_column_q  <= column;
      req_wdata_q   <= reg_req_i.wdata[HT_THRESHOLD_W-1:0];
      req_bitmask_q <= bitmask;
      if (ht_hit) begin
        req_error_q <= reg_req_i.addr[REG_ADDR_W-1:WORD_LSB] !=
                       HT_THRESHOLD_ADDR[REG_ADDR_W-1:WORD_LSB];
      end else begin
        req_error_q <= 32'(column) >= CORE_PHI;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shadow and active registers
  // --------------------------------------------------------------------------
  logic [HT_THRESHOLD_W-1:0]             ht_shadow_q;
  logic [HT_THRESHOLD_W-1:0]             ht_active_q;
  logic [      CORE_PHI-1:0][TRIG_W-1:0] cos_shadow_q;
  logic [      CORE_PHI-1:0][TRIG_W-1:0] sin_shadow_q;
  logic [      CORE_PHI-1:0][TRIG_W-1:0] cos_active_q;
  logic [      CORE_PHI-1:0][TRIG_W-1:0] sin_active_q;
  logic                                  write_en;

  assign write_en = req_valid_q && req_write_q && !req_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_shadow_q  <= HT_THRESHOLD_W'(HT_THRESHOLD_RESET);
      cos_shadow_q <= '0;
      sin_shadow_q <= '0;
    end else if (write_en) begin
      if (req_ht_q) begin
        ht_shadow_q <= (ht_shadow_q & ~req_bitmask_q) | (req_wdata_q & req_bitmask_q);
      end else begin
        for (int j = 0; j < CORE_PHI; j++) begin
          if (req_column_q == TRIG_COL_W'(j) && !req_sin_q) begin
            cos_shadow_q[j] <= (cos_shadow_q[j] & ~req_bitmask_q[TRIG_W-1:0]) |
                               (req_wdata_q[TRIG_W-1:0] & req_bitmask_q[TRIG_W-1:0]);
          end
          if (req_column_q == TRIG_COL_W'(j) && req_sin_q) begin
            sin_shadow_q[j] <= (sin_shadow_q[j] & ~req_bitmask_q[TRIG_W-1:0]) |
                               (req_wdata_q[TRIG_W-1:0] & req_bitmask_q[TRIG_W-1:0]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_active_q  <= HT_THRESHOLD_W'(HT_THRESHOLD_RESET);
      cos_active_q <= '0;
      sin_active_q <= '0;
    end else if (cfg_commit_i) begin
      ht_active_q  <= ht_shadow_q;
      cos_active_q <= cos_shadow_q;
      sin_active_q <= sin_shadow_q;
    end
  end

  assign ht_threshold_o = ht_active_q;
  assign cos_o          = cos_active_q;
  assign sin_o          = sin_active_q;

  // --------------------------------------------------------------------------
  // Read and response
  // --------------------------------------------------------------------------
  logic     [    TRIG_W-1:0] trig_word;
  logic     [REG_DATA_W-1:0] read_word;
  reg_rsp_t                  rsp_q;

  always_comb begin
    trig_word = '0;
    for (int j = 0; j < CORE_PHI; j++) begin
      if (req_column_q == TRIG_COL_W'(j)) begin
        trig_word = req_sin_q ? sin_shadow_q[j] : cos_shadow_q[j];
      end
    end
  end

  always_comb begin
    if (req_error_q) begin
      read_word = '0;
    end else if (req_ht_q) begin
      read_word = REG_DATA_W'(ht_shadow_q);
    end else begin
      read_word = REG_DATA_W'(signed'(trig_word));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (req_valid_q) begin
      rsp_q.ready <= 1'b1;
      rsp_q.error <= req_error_q;
      rsp_q.rdata <= read_word;
    end else begin
      rsp_q <= '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(one_request_in_flight_a, (ht_hit || trig_hit) |-> !req_valid_q && !rsp_q.ready,
              clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(response_known_a, reg_rsp_o, clk_i, rst_ni)

endmodule

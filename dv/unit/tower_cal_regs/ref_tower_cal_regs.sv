// ============================================================================
// ref_tower_cal_regs.sv : reference, the calibration table on clk_i with load
// multiplexers as it was before the clock gates (unchanged logic)
// ============================================================================

module ref_tower_cal_regs
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_cal_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       cfg_commit_i,
    input  reg_req_t   reg_req_i,
    output reg_rsp_t   reg_rsp_o,
    output cal_table_t active_o
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam int BANK_SIZE  = 32;
  localparam int BANK_W     = $clog2(BANK_SIZE);
  localparam int NUM_BANKS  = (NUM_TOWERS + BANK_SIZE - 1) / BANK_SIZE;
  localparam int BANK_IDX_W = CAL_TOWER_W - BANK_W;
  // verilog_format: on

  if (CAL_PEDESTAL_LSB != 0 || CAL_GAIN_LSB != CAL_PEDESTAL_W ||
      CAL_NOISE_LSB != CAL_GAIN_LSB + CAL_GAIN_W || CAL_MASK_BIT != CAL_NOISE_LSB + CAL_NOISE_W)
  begin : g_layout_error
    $error("ref_tower_cal_regs: cal_word_t differs from the calibration register fields");
  end

  // --------------------------------------------------------------------------
  // Request capture
  // --------------------------------------------------------------------------
  // The bus fans out across the chip, so only the range hit is decoded before
  // the request is registered.
  logic       hit;
  logic       req_valid_q;
  logic       req_write_q;
  logic       req_error_q;
  cal_tower_t req_tower_q;
  logic       req_layer_q;
  cal_word_t  req_wdata_q;
  cal_word_t  req_bitmask_q;
  cal_tower_t tower;
  cal_word_t  bitmask;

  assign hit   = reg_req_i.valid && reg_req_i.addr >= CAL_BASE && reg_req_i.addr <= CAL_END;
  assign tower = reg_req_i.addr[CAL_TOWER_LSB+:CAL_TOWER_W];

  always_comb begin
    for (int b = 0; b < CAL_WORD_W; b++) begin
      bitmask[b] = reg_req_i.strb[b/BYTE_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit) begin
      req_write_q   <= reg_req_i.write;
      req_error_q   <= (32'(tower) >= NUM_TOWERS);
      req_tower_q   <= tower;
      req_layer_q   <= reg_req_i.addr[CAL_LAYER_BIT];
      req_wdata_q   <= reg_req_i.wdata[CAL_WORD_W-1:0];
      req_bitmask_q <= bitmask;
    end
  end

  // --------------------------------------------------------------------------
  // Shadow and active tables
  // --------------------------------------------------------------------------
  cal_table_t shadow_q;
  cal_table_t active_q;
  logic       write_en;

  assign write_en = req_valid_q && req_write_q && !req_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= {(NUM_TOWERS * NUM_LAYERS) {CAL_WORD_RESET}};
    end else if (write_en) begin
      for (int t = 0; t < NUM_TOWERS; t++) begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          if (req_tower_q == CAL_TOWER_W'(t) && req_layer_q == layer[0]) begin
            shadow_q[t][layer] <= (shadow_q[t][layer] & ~req_bitmask_q) |
                                  (req_wdata_q & req_bitmask_q);
          end
        end
      end
    end
  end

  // A write in the cycle of the commit misses that commit, as the
  // nonblocking copy takes the old shadow value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= {(NUM_TOWERS * NUM_LAYERS) {CAL_WORD_RESET}};
    end else if (cfg_commit_i) begin
      active_q <= shadow_q;
    end
  end

  assign active_o = active_q;

  // --------------------------------------------------------------------------
  // Read: bank select, then final select
  // --------------------------------------------------------------------------
  cal_word_t [ NUM_BANKS-1:0] bank_word;
  cal_word_t [ NUM_BANKS-1:0] bank_q;
  logic      [BANK_IDX_W-1:0] bank_idx_q;
  logic                       rd_valid_q;
  logic                       rd_error_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_word[b] = '0;
      for (int i = 0; i < BANK_SIZE; i++) begin
        if (b * BANK_SIZE + i < NUM_TOWERS && req_tower_q[BANK_W-1:0] == BANK_W'(i)) begin
          bank_word[b] = shadow_q[b*BANK_SIZE+i][req_layer_q];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= req_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      bank_q     <= bank_word;
      bank_idx_q <= req_tower_q[CAL_TOWER_W-1:BANK_W];
      rd_error_q <= req_error_q;
    end
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  reg_rsp_t  rsp_q;
  cal_word_t read_word;

  always_comb begin
    read_word = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_idx_q == BANK_IDX_W'(b)) begin
        read_word = bank_q[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (rd_valid_q) begin
      rsp_q.ready <= 1'b1;
      rsp_q.error <= rd_error_q;
      rsp_q.rdata <= rd_error_q ? '0 : REG_DATA_W'(read_word);
    end else begin
      rsp_q <= '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(one_request_in_flight_a, hit |-> !req_valid_q && !rd_valid_q && !rsp_q.ready, clk_i,
              rst_ni)
  `DBK_ASSERT(request_stable_a, req_valid_q |-> $stable(reg_req_i.addr), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(response_known_a, reg_rsp_o, clk_i, rst_ni)

endmodule

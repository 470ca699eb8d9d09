// ============================================================================
// dbk_tower_cal_port.sv : calibration table request and response
// ============================================================================

module dbk_tower_cal_port
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_cal_pkg::*;
#(
    parameter  int BANK_SIZE  = 32,
    localparam int BANK_W     = $clog2(BANK_SIZE),
    localparam int NUM_BANKS  = (NUM_TOWERS + BANK_SIZE - 1) / BANK_SIZE,
    localparam int BANK_IDX_W = CAL_TOWER_W - BANK_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    output logic                       write_o,
    output cal_tower_t                 tower_o,
    output logic                       layer_o,
    output cal_word_t                  wdata_o,
    output cal_word_t                  bitmask_o,
    input  cal_word_t  [NUM_BANKS-1:0] bank_word_i
);

  `include "dbk_assert.svh"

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

  assign write_o   = req_valid_q && req_write_q && !req_error_q;
  assign tower_o   = req_tower_q;
  assign layer_o   = req_layer_q;
  assign wdata_o   = req_wdata_q;
  assign bitmask_o = req_bitmask_q;

  // --------------------------------------------------------------------------
  // Read: bank select, then final select
  // --------------------------------------------------------------------------
  cal_word_t [ NUM_BANKS-1:0] bank_q;
  logic      [BANK_IDX_W-1:0] bank_idx_q;
  logic                       rd_valid_q;
  logic                       rd_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= req_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      bank_q     <= bank_word_i;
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

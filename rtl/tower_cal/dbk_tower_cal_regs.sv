// ============================================================================
// dbk_tower_cal_regs.sv : calibration table, port and banks
// ============================================================================

module dbk_tower_cal_regs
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
  localparam int NUM_BANKS  = (NUM_TOWERS + BANK_SIZE - 1) / BANK_SIZE;
  // verilog_format: on

  if (CAL_PEDESTAL_LSB != 0 || CAL_GAIN_LSB != CAL_PEDESTAL_W ||
      CAL_NOISE_LSB != CAL_GAIN_LSB + CAL_GAIN_W || CAL_MASK_BIT != CAL_NOISE_LSB + CAL_NOISE_W)
  begin : g_layout_error
    $error("dbk_tower_cal_regs: cal_word_t differs from the calibration register fields");
  end

  // --------------------------------------------------------------------------
  // Request and response
  // --------------------------------------------------------------------------
  cal_word_t  [NUM_BANKS-1:0] bank_word;
  logic                       write_en;
  cal_tower_t                 req_tower;
  logic                       req_layer;
  cal_word_t                  req_wdata;
  cal_word_t                  req_bitmask;

  dbk_tower_cal_port #(
      .BANK_SIZE(BANK_SIZE)
  ) u_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o),
      .write_o    (write_en),
      .tower_o    (req_tower),
      .layer_o    (req_layer),
      .wdata_o    (req_wdata),
      .bitmask_o  (req_bitmask),
      .bank_word_i(bank_word)
  );

  // --------------------------------------------------------------------------
  // Banks: write decode, read select, shadow and active words
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // verilog_format: off
    localparam int FIRST  = b * BANK_SIZE;
    localparam int TOWERS = (NUM_TOWERS - FIRST < BANK_SIZE) ? NUM_TOWERS - FIRST : BANK_SIZE;
    // verilog_format: on

    dbk_tower_cal_bank #(
        .BANK     (b),
        .BANK_SIZE(BANK_SIZE),
        .TOWERS   (TOWERS)
    ) u_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .write_i  (write_en),
        .tower_i  (req_tower),
        .layer_i  (req_layer),
        .wdata_i  (req_wdata),
        .bitmask_i(req_bitmask),
        .commit_i (cfg_commit_i),
        .rdata_o  (bank_word[b]),
        .active_o (active_o[FIRST+:TOWERS])
    );
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT_KNOWN(write_known_a, write_en, clk_i, rst_ni)
  `DBK_ASSERT(write_in_table_a, write_en |-> 32'(req_tower) < NUM_TOWERS, clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_tower_cal_layer.sv : pedestal and gain stages of one layer
// ============================================================================

module dbk_tower_cal_layer
  import dbk_pkg::*;
  import dbk_cal_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic      [RAW_W-1:0] raw_i,
    input  cal_word_t             cal_i,
    output logic      [ ET_W-1:0] value_o,
    output logic                  masked_o
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam int                   PRODUCT_W = RAW_W + CAL_GAIN_W;
  localparam int                   SCALED_W  = PRODUCT_W - CAL_GAIN_FRAC;
  localparam logic [PRODUCT_W-1:0] ROUND     = PRODUCT_W'(1) << (CAL_GAIN_FRAC - 1);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Pedestal
  // --------------------------------------------------------------------------
  logic [        RAW_W:0] difference;
  logic [      RAW_W-1:0] excess_q;
  logic [ CAL_GAIN_W-1:0] gain_q;
  logic [CAL_NOISE_W-1:0] noise_s2_q;
  logic                   mask_s2_q;
  logic                   sat_s2_q;

  assign difference = {1'b0, raw_i} - {1'b0, cal_i.pedestal};

  always_ff @(posedge clk_i) begin
    excess_q   <= difference[RAW_W] ? '0 : difference[RAW_W-1:0];
    gain_q     <= cal_i.gain;
    noise_s2_q <= cal_i.noise;
    mask_s2_q  <= cal_i.mask;
    sat_s2_q   <= (raw_i == ET_SAT);
  end

  // --------------------------------------------------------------------------
  // Gain with rounding
  // --------------------------------------------------------------------------
  logic [   SCALED_W-1:0] scaled_q;
  logic [CAL_NOISE_W-1:0] noise_s3_q;
  logic                   mask_s3_q;
  logic                   sat_s3_q;

  always_ff @(posedge clk_i) begin
    scaled_q   <= SCALED_W'((PRODUCT_W'(excess_q) * PRODUCT_W'(gain_q) + ROUND) >> CAL_GAIN_FRAC);
    noise_s3_q <= noise_s2_q;
    mask_s3_q  <= mask_s2_q;
    sat_s3_q   <= sat_s2_q;
  end

  // --------------------------------------------------------------------------
  // Clamp, noise threshold, overrides
  // --------------------------------------------------------------------------
  logic [ET_W-1:0] clamped;

  assign clamped = (|scaled_q[SCALED_W-1:ET_W]) ? ET_SAT : scaled_q[ET_W-1:0];

  always_comb begin
    if (mask_s3_q) begin
      value_o = '0;
    end else if (sat_s3_q) begin
      value_o = ET_SAT;
    end else if (clamped < ET_W'(noise_s3_q)) begin
      value_o = '0;
    end else begin
      value_o = clamped;
    end
  end

  assign masked_o = mask_s3_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT_KNOWN(cal_known_a, cal_i, clk_i, rst_ni)
  `DBK_ASSERT(masked_reads_zero_a, mask_s3_q |-> value_o == '0, clk_i, rst_ni)
  `DBK_ASSERT(saturated_stays_saturated_a, sat_s3_q && !mask_s3_q |-> value_o == ET_SAT, clk_i,
              rst_ni)
  `DBK_ASSERT(noise_cut_a, value_o != '0 |-> value_o >= ET_W'(noise_s3_q) || sat_s3_q, clk_i,
              rst_ni)

endmodule

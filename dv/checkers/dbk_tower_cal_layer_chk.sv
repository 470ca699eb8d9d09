// ============================================================================
// dbk_tower_cal_layer_chk.sv : layer value against its raw input and table
// ============================================================================

module dbk_tower_cal_layer_chk
  import dbk_pkg::*;
  import dbk_cal_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic      [RAW_W-1:0] raw_i,
    input cal_word_t             cal_i,
    input logic      [ ET_W-1:0] value_i,
    input logic                  masked_i
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam int unsigned HALF_LSB = 2 ** (CAL_GAIN_FRAC - 1);
  localparam int unsigned ONE_LSB  = 2 ** CAL_GAIN_FRAC;
  // verilog_format: on

  // ==========================================================================
  // Inputs of the tower at the output
  // ==========================================================================
  // The unit registers its input twice before the output, so two stages of
  // history are kept.
  logic      [1:0][RAW_W-1:0] raw_history_q;
  cal_word_t [1:0]            cal_history_q;

  always_ff @(posedge clk_i) begin
    raw_history_q <= {raw_history_q[0], raw_i};
    cal_history_q <= {cal_history_q[0], cal_i};
  end

  // ==========================================================================
  // Unrounded product and noise floor in LSB fractions
  // ==========================================================================
  logic        raw_saturated;
  logic        scaled_path;
  int unsigned excess;
  int unsigned product;
  int unsigned noise_floor;
  logic        rounds_to_value;

  assign raw_saturated = raw_history_q[1] == ET_SAT;
  assign scaled_path = !cal_history_q[1].mask && !raw_saturated;
  assign excess = (raw_history_q[1] > cal_history_q[1].pedestal) ?
      int'(raw_history_q[1]) - int'(cal_history_q[1].pedestal) : 0;
  assign product = excess * int'(cal_history_q[1].gain) + HALF_LSB;
  assign noise_floor = (cal_history_q[1].noise == '0) ?
      ONE_LSB : int'(cal_history_q[1].noise) * ONE_LSB;
  assign rounds_to_value = int'(value_i) * ONE_LSB <= product &&
      product < (int'(value_i) + 1) * ONE_LSB;

  `DBK_ASSERT(mask_follows_table_a, masked_i == cal_history_q[1].mask, clk_i, rst_ni)
  `DBK_ASSERT(saturated_input_a, !cal_history_q[1].mask && raw_saturated |-> value_i == ET_SAT,
              clk_i, rst_ni)
  `DBK_ASSERT(gain_rounding_a,
              scaled_path && value_i != '0 && value_i != ET_SAT |-> rounds_to_value, clk_i, rst_ni)
  `DBK_ASSERT(clamp_at_full_scale_a,
              scaled_path && value_i == ET_SAT |-> product >= int'(ET_SAT) * ONE_LSB, clk_i, rst_ni)
  `DBK_ASSERT(zero_below_noise_a, scaled_path && value_i == '0 |-> product < noise_floor, clk_i,
              rst_ni)
  `DBK_ASSERT(noise_floor_a, value_i != '0 |-> value_i >= ET_W'(cal_history_q[1].noise), clk_i,
              rst_ni)

endmodule

bind dbk_tower_cal_layer dbk_tower_cal_layer_chk u_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .raw_i   (raw_i),
    .cal_i   (cal_i),
    .value_i (value_o),
    .masked_i(masked_o)
);

// ============================================================================
// dbk_link_select.sv : link or playback words for the lanes
// ============================================================================

module dbk_link_select
  import dbk_pkg::*;
  import dbk_link_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       pb_active_i,
    input  logic       [NUM_LANES-1:0] link_valid_i,
    input  lane_word_t [NUM_LANES-1:0] link_data_i,
    input  logic       [NUM_LANES-1:0] pb_valid_i,
    input  lane_word_t [NUM_LANES-1:0] pb_data_i,
    output logic       [NUM_LANES-1:0] lane_valid_o,
    output lane_word_t [NUM_LANES-1:0] lane_data_o
);

  `include "dbk_assert.svh"

  assign lane_valid_o = pb_active_i ? pb_valid_i : link_valid_i;
  assign lane_data_o  = pb_active_i ? pb_data_i : link_data_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT_KNOWN(pb_active_known_a, pb_active_i, clk_i, rst_ni)

endmodule

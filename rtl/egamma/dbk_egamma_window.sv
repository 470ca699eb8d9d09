// ============================================================================
// dbk_egamma_window.sv : e/gamma line buffer and window
// ============================================================================

module dbk_egamma_window
  import dbk_pkg::*;
  import dbk_egamma_pkg::*;
#(
    parameter eg_layer_e LAYER = EG_LAYER_EM
) (
    input logic clk_i,
    input logic rst_ni,

    // Row-group stream
    input logic                                        rows_valid_i,
    input logic                   [       GROUP_W-1:0] rows_group_i,
    input logic                                        rows_flush_i,
    input eg_types#(LAYER)::row_t [ROWS_PER_GROUP-1:0] current_i,

    // Window of one core group
    output eg_ctl_t                                  ctl_o,
    output eg_types#(LAYER)::row_t [EG_WIN_ROWS-1:0] window_o
);

  `include "dbk_assert.svh"

  typedef eg_types#(LAYER)::row_t row_t;

  // ==========================================================================
  // Line buffer
  // ==========================================================================
  row_t [ROWS_PER_GROUP-1:0] previous_q;
  row_t [      EG_REACH-1:0] oldest_q;
  logic                      current_valid_q;
  logic                      current_flush_q;
  logic [       GROUP_W-1:0] current_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_flush_q <= 1'b0;
      current_group_q <= '0;
    end else begin
      current_valid_q <= rows_valid_i;
      current_flush_q <= rows_flush_i;
      current_group_q <= rows_group_i;
    end
  end

  // The halo is wider than the 5x5 reach, so rows of the previous crossing
  // and the flush group never enter a core window and need no clearing.
  always_ff @(posedge clk_i) begin
    if (current_valid_q) begin
      previous_q <= current_i;
      oldest_q   <= previous_q[ROWS_PER_GROUP-1-:EG_REACH];
    end
  end

  // ==========================================================================
  // Window and batch
  // ==========================================================================
  assign window_o = {current_i[EG_REACH-1:0], previous_q, oldest_q};

  assign ctl_o.valid = current_valid_q && !current_flush_q &&
      (int'(current_group_q) >= EG_FIRST_GROUP) && (int'(current_group_q) <= EG_LAST_GROUP);
  assign ctl_o.batch = EG_BATCH_W'(current_group_q - GROUP_W'(EG_FIRST_GROUP));

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT_KNOWN(ctl_known_a, ctl_o.valid, clk_i, rst_ni)
  `DBK_ASSERT(window_known_a, ctl_o.valid |-> !$isunknown(window_o), clk_i, rst_ni)

endmodule

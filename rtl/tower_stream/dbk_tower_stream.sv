// ============================================================================
// dbk_tower_stream.sv : row-group stream of the calibrated array
// ============================================================================

module dbk_tower_stream
  import dbk_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       tower_valid_i,
    input  tower_array_t               towers_i,
    input  xing_tag_t                  tower_tag_i,
    input  lane_mask_t                 tower_fail_i,
    output logic                       rows_valid_o,
    output logic         [GROUP_W-1:0] rows_group_o,
    output logic                       rows_first_o,
    output logic                       rows_flush_o,
    output row_group_t                 rows_o,
    output xing_tag_t                  rows_tag_o,
    output lane_mask_t                 rows_fail_o
);

  `include "dbk_assert.svh"

  localparam logic [GROUP_W-1:0] FLUSH_GROUP = GROUP_W'(NUM_GROUPS);

  // --------------------------------------------------------------------------
  // Group sequencer
  // --------------------------------------------------------------------------
  logic               active_q;
  logic [GROUP_W-1:0] next_group_q;
  logic               send;
  logic [GROUP_W-1:0] group;

  assign send  = tower_valid_i || active_q;
  assign group = tower_valid_i ? '0 : next_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      next_group_q <= '0;
    end else if (send) begin
      active_q     <= (group != FLUSH_GROUP);
      next_group_q <= group + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Row select
  // --------------------------------------------------------------------------
  row_group_t rows;

  always_comb begin
    rows = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group == GROUP_W'(g)) begin
        for (int i = 0; i < ROWS_PER_GROUP; i++) begin
          rows[i] = towers_i[ROWS_PER_GROUP*g+i];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output registers
  // --------------------------------------------------------------------------
  logic                     rows_valid_q;
  logic       [GROUP_W-1:0] rows_group_q;
  logic                     rows_first_q;
  logic                     rows_flush_q;
  row_group_t               rows_q;
  xing_tag_t                rows_tag_q;
  lane_mask_t               rows_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_valid_q <= 1'b0;
      rows_group_q <= '0;
      rows_first_q <= 1'b0;
      rows_flush_q <= 1'b0;
      rows_q       <= '0;
      rows_tag_q   <= '0;
      rows_fail_q  <= '0;
    end else begin
      rows_valid_q <= send;
      rows_group_q <= send ? group : '0;
      rows_first_q <= tower_valid_i;
      rows_flush_q <= send && group == FLUSH_GROUP;
      rows_q       <= send ? rows : '0;
      if (tower_valid_i) begin
        rows_tag_q  <= tower_tag_i;
        rows_fail_q <= tower_fail_i;
      end
    end
  end

  assign rows_valid_o = rows_valid_q;
  assign rows_group_o = rows_group_q;
  assign rows_first_o = rows_first_q;
  assign rows_flush_o = rows_flush_q;
  assign rows_o       = rows_q;
  assign rows_tag_o   = rows_tag_q;
  assign rows_fail_o  = rows_fail_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(no_load_while_sending_a, tower_valid_i |-> !active_q, clk_i, rst_ni)
  `DBK_ASSERT(groups_consecutive_a,
              rows_valid_q && !rows_flush_q |=> rows_valid_q && rows_group_q == $past(rows_group_q)
              + 1'b1, clk_i, rst_ni)
  `DBK_ASSERT(flush_is_zero_a, rows_flush_q |-> rows_q == '0, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(rows_valid_known_a, rows_valid_o, clk_i, rst_ni)

endmodule

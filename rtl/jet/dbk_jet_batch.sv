// ============================================================================
// dbk_jet_batch.sv : batch control pipeline of the jet finder
// ============================================================================

module dbk_jet_batch
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        rows_valid_i,
    input  logic       [   GROUP_W-1:0] rows_group_i,
    output batch_ctl_t [JET_STAGES-1:0] ctl_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Batch of each core row group
  // ==========================================================================
  batch_ctl_t ctl_in;
  batch_ctl_t [JET_STAGES-1:0] ctl_q;

  always_comb begin
    ctl_in          = '0;
    ctl_in.valid    = rows_valid_i && (rows_group_i >= GROUP_W'(FIRST_BATCH_GROUP));
    ctl_in.first    = rows_group_i == GROUP_W'(FIRST_BATCH_GROUP);
    ctl_in.tile_row = rows_group_i - GROUP_W'(FIRST_BATCH_GROUP);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < JET_STAGES; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_in;
      for (int s = 1; s < JET_STAGES; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  assign ctl_o = ctl_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT(tile_row_in_core_a, ctl_in.valid |-> ctl_in.tile_row < GROUP_W'(CORE_GROUPS), clk_i,
              rst_ni)

endmodule

// ============================================================================
// dbk_jet.sv : jet finder with pile-up subtraction
// ============================================================================

module dbk_jet
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_jet_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row-group stream
    input logic                     rows_valid_i,
    input logic       [GROUP_W-1:0] rows_group_i,
    input logic                     rows_first_i,
    input logic                     rows_flush_i,
    input row_group_t               rows_i,

    // Pile-up terms of the seed rows
    input logic                                     pu_valid_i,
    input logic [ROWS_PER_GROUP-1:0][PU_TERM_W-1:0] pu_i,

    // Register bus
    input  logic     cfg_commit_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Candidate batches
    output logic                      jet_valid_o,
    output logic                      jet_first_o,
    output jet_cand_t [JET_BATCH-1:0] jet_cand_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // JET_SEED_THRESHOLD register
  // ==========================================================================
  localparam int THRESHOLD_W = SEED_SUM_W;
  localparam reg_field_t [0:0] REG_FIELDS = '{
      '{
          addr: JET_SEED_THRESHOLD_ADDR,
          width: REG_WIDTH_W'(THRESHOLD_W),
          sign: 1'b0,
          reset: REG_DATA_W'(JET_SEED_THRESHOLD_RESET)
      }
  };
  localparam reg_range_t [0:0] REG_RANGES = '{
      '{first: JET_SEED_THRESHOLD_ADDR, last: JET_PHYS_END}
  };

  logic [THRESHOLD_W-1:0] threshold_active;

  dbk_param_regs #(
      .NUM_FIELDS      (1),
      .NUM_RANGES      (1),
      .FIELDS          (REG_FIELDS),
      .RANGES          (REG_RANGES),
      .VALUE_W         (THRESHOLD_W),
      .REGISTER_REQUEST(1'b0)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_commit_i(cfg_commit_i),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .active_o    (threshold_active)
  );

  // ==========================================================================
  // Tower totals and row taps
  // ==========================================================================
  total_group_t                       totals;
  total_row_t                         above_row;
  total_row_t   [WINDOW_HI:WINDOW_LO] sum_frame;

  dbk_jet_feed u_feed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rows_valid_i(rows_valid_i),
      .rows_first_i(rows_first_i),
      .rows_i      (rows_i),
      .totals_o    (totals),
      .above_o     (above_row),
      .frame_o     (sum_frame)
  );

  // ==========================================================================
  // Seed test and window sums
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                seeds;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][JET_SUM_W-1:0] jet_sums;
  logic [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                jet_sats;

  dbk_jet_seed u_seed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .totals_i   (totals),
      .above_i    (above_row),
      .below_i    (rows_i[0]),
      .threshold_i(threshold_active),
      .seed_o     (seeds)
  );

  dbk_jet_sum u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .frame_i(sum_frame),
      .sum_o  (jet_sums),
      .sat_o  (jet_sats)
  );

  // ==========================================================================
  // Batch control
  // ==========================================================================
  localparam int PICK_STAGE = SEED_STAGES - 1;
  localparam int OUT_STAGE = JET_STAGES - 1;

  batch_ctl_t [JET_STAGES-1:0] batch_ctl;

  dbk_jet_batch u_batch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rows_valid_i(rows_valid_i),
      .rows_group_i(rows_group_i),
      .ctl_o       (batch_ctl)
  );

  // ==========================================================================
  // Tile select
  // ==========================================================================
  tile_pick_t [JET_BATCH-1:0] picks;

  dbk_jet_tile u_tile (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (batch_ctl[PICK_STAGE].valid),
      .seed_i    (seeds),
      .sum_i     (jet_sums),
      .sat_i     (jet_sats),
      .pu_valid_i(pu_valid_i),
      .pu_i      (pu_i),
      .pick_o    (picks)
  );

  // ==========================================================================
  // Subtraction and candidate batch
  // ==========================================================================
  dbk_jet_cand u_cand (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pick_valid_i(batch_ctl[PICK_STAGE+1].valid),
      .pick_row_i  (batch_ctl[PICK_STAGE+1].tile_row),
      .pick_i      (picks),
      .out_valid_i (batch_ctl[OUT_STAGE].valid),
      .out_first_i (batch_ctl[OUT_STAGE].first),
      .jet_valid_o (jet_valid_o),
      .jet_first_o (jet_first_o),
      .jet_cand_o  (jet_cand_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [             GROUP_W-1:0] next_group;
  logic                            last_batch;
  logic [JET_LAST_BATCH_DELAY-1:0] first_line_q;

  assign next_group = rows_group_i + 1'b1;
  assign last_batch = jet_valid_o && (batch_ctl[OUT_STAGE].tile_row == GROUP_W'(CORE_GROUPS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_line_q <= '0;
    end else begin
      first_line_q <= {first_line_q[JET_LAST_BATCH_DELAY-2:0], rows_valid_i && rows_first_i};
    end
  end
`endif

  `DBK_ASSERT(first_is_group_zero_a, rows_valid_i && rows_first_i |-> rows_group_i == '0, clk_i,
              rst_ni)
  `DBK_ASSERT(group_zero_is_first_a, rows_valid_i && rows_group_i == '0 |-> rows_first_i, clk_i,
              rst_ni)
  `DBK_ASSERT(flush_is_last_zero_group_a,
              rows_valid_i && rows_flush_i |-> rows_group_i == GROUP_W'(NUM_GROUPS) && rows_i == '0,
              clk_i, rst_ni)
  `DBK_ASSERT(last_group_is_flush_a,
              rows_valid_i && rows_group_i == GROUP_W'(NUM_GROUPS) |-> rows_flush_i, clk_i, rst_ni)
  `DBK_ASSERT(groups_back_to_back_a,
              rows_valid_i && !rows_flush_i |=> rows_valid_i && rows_group_i == $past(next_group),
              clk_i, rst_ni)
  `DBK_ASSERT(reg_rsp_after_req_a, reg_rsp_o.ready |-> $past(reg_req_i.valid), clk_i, rst_ni)

  // dbk_top places the output formatter by JET_LAST_BATCH_DELAY
  `DBK_ASSERT(last_batch_delay_a, last_batch == first_line_q[JET_LAST_BATCH_DELAY-1], clk_i, rst_ni)

endmodule

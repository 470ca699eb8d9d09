// ============================================================================
// dbk_link_rx.sv : link receivers, deskew and lane status
// ============================================================================

module dbk_link_rx
  import dbk_pkg::*;
  import dbk_link_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic       [ NUM_LANES-1:0] link_valid_i,
    input  lane_word_t [ NUM_LANES-1:0] link_data_i,
    input  logic                        pb_active_i,
    input  logic       [ NUM_LANES-1:0] pb_valid_i,
    input  lane_word_t [ NUM_LANES-1:0] pb_data_i,
    input  logic                        pb_bcn_valid_i,
    input  logic       [     TAG_W-1:0] pb_bcn_i,
    input  logic                        xing_start_i,
    input  xing_tag_t                   xing_tag_i,
    input  logic                        cfg_commit_i,
    input  logic                        cnt_clear_i,
    input  reg_req_t                    reg_req_i,
    output reg_rsp_t                    reg_rsp_o,
    output logic                        align_valid_o,
    output logic       [WORD_IDX_W-1:0] align_word_o,
    output logic                        align_last_o,
    output lane_word_t [ NUM_LANES-1:0] align_data_o,
    output lane_mask_t                  align_fail_o,
    output xing_tag_t                   align_tag_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Configuration
  // ==========================================================================
  logic           [LATENCY_W-1:0] align_latency;
  lane_mask_t                     lane_enable;
  logic           [  LIMIT_W-1:0] lock_good;
  logic           [  LIMIT_W-1:0] lock_bad;
  logic           [  LIMIT_W-1:0] bcn_limit;
  lane_state_e                    lane_state    [NUM_LANES];
  lane_counters_t                 lane_counters [NUM_LANES];
  lane_status_e                   lane_status   [NUM_LANES];

  dbk_link_rx_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_commit_i   (cfg_commit_i),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .lane_state_i   (lane_state),
      .lane_counters_i(lane_counters),
      .align_latency_o(align_latency),
      .lane_enable_o  (lane_enable),
      .lock_good_o    (lock_good),
      .lock_bad_o     (lock_bad),
      .bcn_limit_o    (bcn_limit)
  );

  // ==========================================================================
  // Lane inputs
  // ==========================================================================
  logic       [NUM_LANES-1:0] lane_valid;
  lane_word_t [NUM_LANES-1:0] lane_data;

  dbk_link_select u_select (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pb_active_i (pb_active_i),
      .link_valid_i(link_valid_i),
      .link_data_i (link_data_i),
      .pb_valid_i  (pb_valid_i),
      .pb_data_i   (pb_data_i),
      .lane_valid_o(lane_valid),
      .lane_data_o (lane_data)
  );

  // ==========================================================================
  // Lane receivers
  // ==========================================================================
  // The read controls keep the register names of dbk_link_align.
  logic                  decide;
  logic [     TAG_W-1:0] decide_expected_q;
  logic                  read_active_q;
  logic [WORD_IDX_W-1:0] read_word_q;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    dbk_lane_rx u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (lane_valid[l]),
        .data_i     (lane_data[l]),
        .enable_i   (lane_enable[l]),
        .lock_good_i(lock_good),
        .lock_bad_i (lock_bad),
        .bcn_limit_i(bcn_limit),
        .decide_i   (decide),
        .expected_i (decide_expected_q),
        .read_en_i  (read_active_q),
        .read_word_i(read_word_q),
        .cnt_clear_i(cnt_clear_i),
        .rdata_o    (align_data_o[l]),
        .status_o   (lane_status[l]),
        .state_o    (lane_state[l]),
        .counters_o (lane_counters[l])
    );
  end

  // ==========================================================================
  // Alignment and readout
  // ==========================================================================
  dbk_link_align u_align (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pb_active_i    (pb_active_i),
      .pb_bcn_valid_i (pb_bcn_valid_i),
      .pb_bcn_i       (pb_bcn_i),
      .xing_start_i   (xing_start_i),
      .xing_tag_i     (xing_tag_i),
      .align_latency_i(align_latency),
      .lane_status_i  (lane_status),
      .decide_o       (decide),
      .expected_o     (decide_expected_q),
      .read_en_o      (read_active_q),
      .read_word_o    (read_word_q),
      .align_valid_o  (align_valid_o),
      .align_word_o   (align_word_o),
      .align_last_o   (align_last_o),
      .align_fail_o   (align_fail_o),
      .align_tag_o    (align_tag_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT(last_is_word8_a,
              align_last_o |-> (align_valid_o && (align_word_o == WORD_IDX_W'(LAST_WORD))), clk_i,
              rst_ni)
  `DBK_ASSERT(words_in_order_a,
              (align_valid_o && !align_last_o) |=> (align_valid_o && ((align_word_o == $past
              (align_word_o) + 1'b1) || (align_word_o == '0))), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(align_valid_known_a, align_valid_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(align_fail_known_a, align_valid_o ? align_fail_o : '0, clk_i, rst_ni)

endmodule

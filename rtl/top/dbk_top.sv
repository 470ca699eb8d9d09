// ============================================================================
// dbk_top.sv : Dubreka-CJT trigger processor top level
// ============================================================================

module dbk_top
  import dbk_pkg::*;
(
    // Core clock and reset
    input logic clk_i,
    input logic rst_ni,

    // Input links
    input logic       [NUM_LANES-1:0] link_valid_i,
    input lane_word_t [NUM_LANES-1:0] link_data_i,

    // Timing port
    input logic bc_strobe_i,
    input logic orbit_i,
    input logic l1a_i,
    input logic ecr_i,

    // Output lanes
    output logic                           out_valid_o,
    output logic                           out_first_o,
    output lane_word_t [NUM_OUT_LANES-1:0] out_data_o,

    // Readout AXI4-Stream
    output logic [WORD_W-1:0] ro_tdata_o,
    output logic              ro_tvalid_o,
    output logic              ro_tlast_o,
    input  logic              ro_tready_i,
    output logic              busy_o,

    // APB4 register port
    input  logic                  pclk_i,
    input  logic                  presetn_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [REG_ADDR_W-1:0] paddr_i,
    input  logic [REG_DATA_W-1:0] pwdata_i,
    input  logic [REG_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [REG_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Fixed formatter start, cycles after group 0 of the row-group stream
  // --------------------------------------------------------------------------
  // The formatter must hold every result of a crossing FMT_RESULT_LEAD cycles
  // before it sends word 0. The tau finder and its sorter are the cluster
  // pipeline at another layer, so the tau list shares EG_LIST_DELAY.
  // verilog_format: off
  localparam int FMT_RESULT_LEAD = 3;
  localparam int EG_LIST_DELAY   = dbk_egamma_pkg::EG_LAST_BATCH_DELAY
                                   + dbk_sorter_pkg::sorter_latency(EG_BATCH, CORE_GROUPS,
                                                                    NUM_OBJECTS);
  localparam int JET_LIST_DELAY  = dbk_jet_pkg::JET_LAST_BATCH_DELAY
                                   + dbk_sorter_pkg::sorter_latency(JET_BATCH, CORE_GROUPS,
                                                                    NUM_OBJECTS);
  localparam int OUT_START_DELAY = FMT_RESULT_LEAD + dbk_sorter_pkg::max_int(
      dbk_sorter_pkg::max_int(EG_LIST_DELAY, JET_LIST_DELAY), dbk_esums_pkg::ESUMS_DONE_DELAY);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Core reset
  // --------------------------------------------------------------------------
  logic core_rst_n;

  dbk_reset_sync u_core_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  logic                                             xing_start;
  logic         [       PHASE_W-1:0]                phase;
  xing_tag_t                                        xing_tag;
  logic                                             acc_valid;
  logic         [         SEQ_W-1:0]                acc_seq;
  logic         [       EVENT_W-1:0]                acc_event;
  logic                                             ro_acc_valid;
  logic         [         SEQ_W-1:0]                ro_acc_seq;
  logic         [       EVENT_W-1:0]                ro_acc_event;
  logic                                             cfg_commit;
  logic                                             cnt_clear;
  run_state_e                                       run_state;
  reg_req_t                                         reg_req;
  reg_rsp_t                                         reg_rsp;
  reg_rsp_t                                         link_rsp;
  reg_rsp_t                                         cal_rsp;
  reg_rsp_t                                         egamma_rsp;
  reg_rsp_t                                         tau_rsp;
  reg_rsp_t                                         jet_rsp;
  reg_rsp_t                                         pileup_rsp;
  reg_rsp_t                                         esums_rsp;
  reg_rsp_t                                         readout_rsp;
  reg_rsp_t                                         spy_rsp;

  logic                                             pb_active;
  logic         [     NUM_LANES-1:0]                pb_valid;
  lane_word_t   [     NUM_LANES-1:0]                pb_data;
  logic                                             pb_bcn_valid;
  logic         [    LINK_BCN_W-1:0]                pb_bcn;

  logic                                             align_valid;
  logic         [    WORD_IDX_W-1:0]                align_word;
  logic                                             align_last;
  lane_word_t   [     NUM_LANES-1:0]                align_data;
  lane_mask_t                                       align_fail;
  xing_tag_t                                        align_tag;

  logic                                             tower_valid;
  tower_array_t                                     towers;
  xing_tag_t                                        tower_tag;
  lane_mask_t                                       tower_fail;

  logic                                             rows_valid;
  logic         [       GROUP_W-1:0]                rows_group;
  logic                                             rows_first;
  logic                                             rows_flush;
  row_group_t                                       rows;
  xing_tag_t                                        rows_tag;
  lane_mask_t                                       rows_fail;

  logic                                             eg_valid;
  logic                                             eg_first;
  eg_batch_t                                        eg_batch;
  logic                                             tau_valid;
  logic                                             tau_first;
  eg_batch_t                                        tau_batch;
  logic                                             jet_valid;
  logic                                             jet_first;
  jet_cand_t    [     JET_BATCH-1:0]                jet_cand;
  jet_batch_t                                       jet_batch;
  logic                                             pu_valid;
  logic         [ROWS_PER_GROUP-1:0][PU_TERM_W-1:0] pu;
  logic                                             jet_sort_valid;
  obj_list_t                                        jet_list;
  logic                                             eg_sort_valid;
  obj_list_t                                        eg_list;
  logic                                             tau_sort_valid;
  obj_list_t                                        tau_list;
  logic                                             sums_valid;
  sums_t                                            sums;

  logic                                             rec_valid;
  record_t                                          rec;
  logic         [         SEQ_W-1:0]                rec_seq;

  // --------------------------------------------------------------------------
  // Configuration, timing and register bus
  // --------------------------------------------------------------------------
  dbk_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .core_rst_async_ni(rst_ni),
      .pclk_i           (pclk_i),
      .presetn_i        (presetn_i),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .bc_strobe_i      (bc_strobe_i),
      .orbit_i          (orbit_i),
      .l1a_i            (l1a_i),
      .ecr_i            (ecr_i),
      .busy_i           (busy_o),
      .xing_start_o     (xing_start),
      .phase_o          (phase),
      .xing_tag_o       (xing_tag),
      .acc_valid_o      (acc_valid),
      .acc_seq_o        (acc_seq),
      .acc_event_o      (acc_event),
      .cfg_commit_o     (cfg_commit),
      .cnt_clear_o      (cnt_clear),
      .run_state_o      (run_state),
      .reg_req_o        (reg_req),
      .reg_rsp_i        (reg_rsp)
  );

  dbk_top_glue u_glue (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .acc_valid_i  (acc_valid),
      .acc_seq_i    (acc_seq),
      .acc_event_i  (acc_event),
      .run_state_i  (run_state),
      .acc_valid_o  (ro_acc_valid),
      .acc_seq_o    (ro_acc_seq),
      .acc_event_o  (ro_acc_event),
      .link_rsp_i   (link_rsp),
      .cal_rsp_i    (cal_rsp),
      .egamma_rsp_i (egamma_rsp),
      .tau_rsp_i    (tau_rsp),
      .jet_rsp_i    (jet_rsp),
      .pileup_rsp_i (pileup_rsp),
      .esums_rsp_i  (esums_rsp),
      .readout_rsp_i(readout_rsp),
      .spy_rsp_i    (spy_rsp),
      .reg_rsp_o    (reg_rsp),
      .jet_cand_i   (jet_cand),
      .jet_batch_o  (jet_batch)
  );

  // --------------------------------------------------------------------------
  // Link receive and alignment
  // --------------------------------------------------------------------------
  dbk_link_rx u_link_rx (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .link_valid_i  (link_valid_i),
      .link_data_i   (link_data_i),
      .pb_active_i   (pb_active),
      .pb_valid_i    (pb_valid),
      .pb_data_i     (pb_data),
      .pb_bcn_valid_i(pb_bcn_valid),
      .pb_bcn_i      (pb_bcn),
      .xing_start_i  (xing_start),
      .xing_tag_i    (xing_tag),
      .cfg_commit_i  (cfg_commit),
      .cnt_clear_i   (cnt_clear),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (link_rsp),
      .align_valid_o (align_valid),
      .align_word_o  (align_word),
      .align_last_o  (align_last),
      .align_data_o  (align_data),
      .align_fail_o  (align_fail),
      .align_tag_o   (align_tag)
  );

  // --------------------------------------------------------------------------
  // Calibration and row-group stream
  // --------------------------------------------------------------------------
  dbk_tower_cal u_tower_cal (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .align_valid_i(align_valid),
      .align_word_i (align_word),
      .align_last_i (align_last),
      .align_data_i (align_data),
      .align_fail_i (align_fail),
      .align_tag_i  (align_tag),
      .cfg_commit_i (cfg_commit),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (cal_rsp),
      .tower_valid_o(tower_valid),
      .towers_o     (towers),
      .tower_tag_o  (tower_tag),
      .tower_fail_o (tower_fail)
  );

  dbk_tower_stream u_tower_stream (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .tower_valid_i(tower_valid),
      .towers_i     (towers),
      .tower_tag_i  (tower_tag),
      .tower_fail_i (tower_fail),
      .rows_valid_o (rows_valid),
      .rows_group_o (rows_group),
      .rows_first_o (rows_first),
      .rows_flush_o (rows_flush),
      .rows_o       (rows),
      .rows_tag_o   (rows_tag),
      .rows_fail_o  (rows_fail)
  );

  // --------------------------------------------------------------------------
  // Finders
  // --------------------------------------------------------------------------
  dbk_egamma u_egamma (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (egamma_rsp),
      .eg_valid_o  (eg_valid),
      .eg_first_o  (eg_first),
      .eg_batch_o  (eg_batch)
  );

  dbk_egamma #(
      .LAYER(dbk_egamma_pkg::EG_LAYER_TOTAL)
  ) u_tau (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (tau_rsp),
      .eg_valid_o  (tau_valid),
      .eg_first_o  (tau_first),
      .eg_batch_o  (tau_batch)
  );

  dbk_pileup u_pileup (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (pileup_rsp),
      .pu_valid_o  (pu_valid),
      .pu_o        (pu)
  );

  dbk_jet u_jet (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .pu_valid_i  (pu_valid),
      .pu_i        (pu),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (jet_rsp),
      .jet_valid_o (jet_valid),
      .jet_first_o (jet_first),
      .jet_cand_o  (jet_cand)
  );

  // --------------------------------------------------------------------------
  // Sorters
  // --------------------------------------------------------------------------
  dbk_sorter #(
      .BATCH      (JET_BATCH),
      .NUM_BATCHES(CORE_GROUPS),
      .NUM_OUT    (NUM_OBJECTS)
  ) u_jet_sorter (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .in_valid_i (jet_valid),
      .in_first_i (jet_first),
      .in_batch_i (jet_batch),
      .out_valid_o(jet_sort_valid),
      .out_list_o (jet_list)
  );

  dbk_sorter #(
      .BATCH      (EG_BATCH),
      .NUM_BATCHES(CORE_GROUPS),
      .NUM_OUT    (NUM_OBJECTS)
  ) u_eg_sorter (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .in_valid_i (eg_valid),
      .in_first_i (eg_first),
      .in_batch_i (eg_batch),
      .out_valid_o(eg_sort_valid),
      .out_list_o (eg_list)
  );

  dbk_sorter #(
      .BATCH      (EG_BATCH),
      .NUM_BATCHES(CORE_GROUPS),
      .NUM_OUT    (NUM_OBJECTS)
  ) u_tau_sorter (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .in_valid_i (tau_valid),
      .in_first_i (tau_first),
      .in_batch_i (tau_batch),
      .out_valid_o(tau_sort_valid),
      .out_list_o (tau_list)
  );

  // --------------------------------------------------------------------------
  // Energy sums
  // --------------------------------------------------------------------------
  dbk_esums u_esums (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .jet_valid_i (jet_valid),
      .jet_cand_i  (jet_cand),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (esums_rsp),
      .sums_valid_o(sums_valid),
      .sums_o      (sums)
  );

  // --------------------------------------------------------------------------
  // Output formatter
  // --------------------------------------------------------------------------
  dbk_out_fmt #(
      .START_DELAY(OUT_START_DELAY)
  ) u_out_fmt (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .rows_first_i    (rows_first),
      .rows_tag_i      (rows_tag),
      .rows_fail_i     (rows_fail),
      .jet_sort_valid_i(jet_sort_valid),
      .jet_list_i      (jet_list),
      .eg_sort_valid_i (eg_sort_valid),
      .eg_list_i       (eg_list),
      .tau_sort_valid_i(tau_sort_valid),
      .tau_list_i      (tau_list),
      .sums_valid_i    (sums_valid),
      .sums_i          (sums),
      .out_valid_o     (out_valid_o),
      .out_first_o     (out_first_o),
      .out_data_o      (out_data_o),
      .rec_valid_o     (rec_valid),
      .rec_o           (rec),
      .rec_seq_o       (rec_seq)
  );

  // --------------------------------------------------------------------------
  // Accept readout
  // --------------------------------------------------------------------------
  dbk_readout u_readout (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .rec_valid_i (rec_valid),
      .rec_i       (rec),
      .rec_seq_i   (rec_seq),
      .acc_valid_i (ro_acc_valid),
      .acc_seq_i   (ro_acc_seq),
      .acc_event_i (ro_acc_event),
      .cfg_commit_i(cfg_commit),
      .cnt_clear_i (cnt_clear),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (readout_rsp),
      .ro_tdata_o  (ro_tdata_o),
      .ro_tvalid_o (ro_tvalid_o),
      .ro_tlast_o  (ro_tlast_o),
      .ro_tready_i (ro_tready_i),
      .busy_o      (busy_o)
  );

  // --------------------------------------------------------------------------
  // Spy and playback
  // --------------------------------------------------------------------------
  dbk_spy u_spy (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .align_valid_i (align_valid),
      .align_word_i  (align_word),
      .align_last_i  (align_last),
      .align_data_i  (align_data),
      .align_fail_i  (align_fail),
      .align_tag_i   (align_tag),
      .out_valid_i   (out_valid_o),
      .out_first_i   (out_first_o),
      .out_data_i    (out_data_o),
      .acc_valid_i   (acc_valid),
      .xing_start_i  (xing_start),
      .phase_i       (phase),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (spy_rsp),
      .pb_active_o   (pb_active),
      .pb_valid_o    (pb_valid),
      .pb_data_o     (pb_data),
      .pb_bcn_valid_o(pb_bcn_valid),
      .pb_bcn_o      (pb_bcn)
  );

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  `DBK_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, core_rst_n)

  // Tau batches and lists in the cycles of the cluster ones
  `DBK_ASSERT(tau_batch_in_step_a, (tau_valid == eg_valid) && (tau_first == eg_first), clk_i,
              core_rst_n)
  `DBK_ASSERT(tau_list_in_step_a, tau_sort_valid == eg_sort_valid, clk_i, core_rst_n)
  `DBK_ASSERT_KNOWN(ro_tvalid_known_a, ro_tvalid_o, clk_i, core_rst_n)

endmodule

// ============================================================================
// dbk_top_glue.sv : accept register, response merge, jet objects
// ============================================================================

module dbk_top_glue
  import dbk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Accept toward the readout
    input  logic                     acc_valid_i,
    input  logic       [  SEQ_W-1:0] acc_seq_i,
    input  logic       [EVENT_W-1:0] acc_event_i,
    input  run_state_e               run_state_i,
    output logic                     acc_valid_o,
    output logic       [  SEQ_W-1:0] acc_seq_o,
    output logic       [EVENT_W-1:0] acc_event_o,

    // Register bus responses
    input  reg_rsp_t link_rsp_i,
    input  reg_rsp_t cal_rsp_i,
    input  reg_rsp_t egamma_rsp_i,
    input  reg_rsp_t tau_rsp_i,
    input  reg_rsp_t jet_rsp_i,
    input  reg_rsp_t pileup_rsp_i,
    input  reg_rsp_t esums_rsp_i,
    input  reg_rsp_t readout_rsp_i,
    input  reg_rsp_t spy_rsp_i,
    output reg_rsp_t reg_rsp_o,

    // Jet objects toward the sorter
    input  jet_cand_t  [JET_BATCH-1:0] jet_cand_i,
    output jet_batch_t                 jet_batch_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Accept register
  // --------------------------------------------------------------------------
  logic               acc_valid_q;
  logic [  SEQ_W-1:0] acc_seq_q;
  logic [EVENT_W-1:0] acc_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_seq_q   <= '0;
      acc_event_q <= '0;
    end else begin
      acc_valid_q <= acc_valid_i;
      acc_seq_q   <= acc_seq_i;
      acc_event_q <= acc_event_i;
    end
  end

  assign acc_valid_o = acc_valid_q;
  assign acc_seq_o = acc_seq_q;
  assign acc_event_o = acc_event_q;

  // --------------------------------------------------------------------------
  // Response merge
  // --------------------------------------------------------------------------
  // Every unit drives an all-zero response outside its own answer.
  assign reg_rsp_o = reg_rsp_t'(link_rsp_i | cal_rsp_i | egamma_rsp_i | tau_rsp_i | jet_rsp_i
                                | pileup_rsp_i | esums_rsp_i | readout_rsp_i | spy_rsp_i);

  // --------------------------------------------------------------------------
  // Jet objects
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < JET_BATCH; i++) begin : g_jet_obj
    assign jet_batch_o[i] = jet_cand_i[i].obj;
  end

  // --------------------------------------------------------------------------
  // Unit timing agreement
  // --------------------------------------------------------------------------
  // dbk_jet takes the pile-up terms of a seed group at its tile select stage,
  // which it reaches SEED_LAG_GROUPS + SEED_STAGES cycles after the group.
  if (dbk_pileup_pkg::PU_LATENCY != dbk_jet_pkg::SEED_LAG_GROUPS + dbk_jet_pkg::SEED_STAGES)
  begin : g_pileup_timing
    $error("pile-up terms leave dbk_pileup out of step with the tile select of dbk_jet");
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(reg_rsp_onehot_a,
              $onehot0({link_rsp_i.ready, cal_rsp_i.ready, egamma_rsp_i.ready, tau_rsp_i.ready,
                        jet_rsp_i.ready, pileup_rsp_i.ready, esums_rsp_i.ready,
                        readout_rsp_i.ready, spy_rsp_i.ready}), clk_i, rst_ni)

  // An accept belongs to a crossing in RUNNING. The run state register still
  // shows STARTING in the accept cycle of the crossing that enters RUNNING.
  `DBK_ASSERT(accept_in_run_a, acc_valid_i |=> (run_state_i == RUN_RUNNING) && ($past(run_state_i)
                               inside {RUN_STARTING, RUN_RUNNING}), clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_tower_cal_select_chk.sv : lane masks against the indexed table
// ============================================================================

module dbk_tower_cal_select_chk
  import dbk_pkg::*;
  import dbk_cal_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 align_valid_i,
    input logic      [     WORD_IDX_W-1:0]                      align_word_i,
    input cal_pair_t [WORDS_PER_FRAME-1:0][TOWERS_PER_WORD-1:0] table_i,
    input tower_t    [TOWERS_PER_WORD-1:0]                      fresh_i
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Table masks of the word at the output
  // ==========================================================================
  // The capture register and the two layer stages give the delay. The word is
  // indexed here rather than decoded as in the unit.
  localparam int OUTPUT_DELAY = 3;

  logic [   OUTPUT_DELAY-1:0]                      word_valid_q;
  logic [     WORD_IDX_W-1:0]                      word_q;
  logic [TOWERS_PER_WORD-1:0]                      word_masked;
  logic [   OUTPUT_DELAY-2:0][TOWERS_PER_WORD-1:0] word_masked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
    end else begin
      word_valid_q <= {word_valid_q[OUTPUT_DELAY-2:0], align_valid_i};
    end
  end

  always_comb begin
    for (int s = 0; s < TOWERS_PER_WORD; s++) begin
      word_masked[s] = 1'b0;
      if (int'(word_q) < WORDS_PER_FRAME) begin
        word_masked[s] = table_i[word_q][s][LAYER_EM].mask && table_i[word_q][s][LAYER_HAD].mask;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    word_q        <= align_word_i;
    word_masked_q <= {word_masked_q[OUTPUT_DELAY-3:0], word_masked};
  end

  // ==========================================================================
  // Idle cycles
  // ==========================================================================
  // Towers of an idle cycle see an all-zero calibration word.
  logic [TOWERS_PER_WORD-1:0] fresh_valid;
  logic                       idle_out_of_range;

  always_comb begin
    idle_out_of_range = 1'b0;
    for (int s = 0; s < TOWERS_PER_WORD; s++) begin
      fresh_valid[s] = fresh_i[s].valid;
      idle_out_of_range |= !fresh_i[s].valid;
      idle_out_of_range |= fresh_i[s].em != '0 && fresh_i[s].em != ET_SAT;
      idle_out_of_range |= fresh_i[s].had != '0 && fresh_i[s].had != ET_SAT;
    end
  end

  `DBK_ASSERT(mask_follows_word_a,
              word_valid_q[OUTPUT_DELAY-1] |-> fresh_valid == ~word_masked_q[OUTPUT_DELAY-2],
              clk_i, rst_ni)
  `DBK_ASSERT(idle_reads_uncalibrated_a, !word_valid_q[OUTPUT_DELAY-1] |-> !idle_out_of_range,
              clk_i, rst_ni)

endmodule

bind dbk_tower_cal_select dbk_tower_cal_select_chk u_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .align_valid_i(align_valid_i),
    .align_word_i (align_word_i),
    .table_i      (table_i),
    .fresh_i      (fresh_o)
);

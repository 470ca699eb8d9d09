// ============================================================================
// dbk_tower_cal_ctrl.sv : control pipeline, words seen and output registers
// ============================================================================

module dbk_tower_cal_ctrl
  import dbk_pkg::*;
#(
    parameter  int CAL_STAGES = 3,
    localparam int ASM_WORDS  = WORDS_PER_FRAME - 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   align_valid_i,
    input  logic [ WORD_IDX_W-1:0] align_word_i,
    input  logic                   align_last_i,
    input  lane_mask_t             align_fail_i,
    input  xing_tag_t              align_tag_i,
    output logic                   out_valid_o,
    output logic                   out_load_o,
    output logic [ WORD_IDX_W-1:0] out_word_o,
    output lane_mask_t             out_fail_o,
    output logic [  ASM_WORDS-1:0] word_seen_o,
    output logic                   tower_valid_o,
    output xing_tag_t              tower_tag_o,
    output lane_mask_t             tower_fail_o
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam int LAST_WORD = WORDS_PER_FRAME - 1;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------
  logic       [CAL_STAGES-1:0]                 stage_valid_q;
  logic       [CAL_STAGES-1:0]                 stage_last_q;
  logic       [CAL_STAGES-1:0][WORD_IDX_W-1:0] stage_word_q;
  xing_tag_t  [CAL_STAGES-1:0]                 stage_tag_q;
  lane_mask_t [CAL_STAGES-1:0]                 stage_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_last_q  <= '0;
      stage_word_q  <= '0;
      stage_tag_q   <= '0;
      stage_fail_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[CAL_STAGES-2:0], align_valid_i};
      stage_last_q  <= {stage_last_q[CAL_STAGES-2:0], align_valid_i && align_last_i};
      stage_word_q  <= {stage_word_q[CAL_STAGES-2:0], align_word_i};
      stage_tag_q   <= {stage_tag_q[CAL_STAGES-2:0], align_tag_i};
      stage_fail_q  <= {stage_fail_q[CAL_STAGES-2:0], align_fail_i};
    end
  end

  logic                  out_valid;
  logic                  out_load;
  logic [WORD_IDX_W-1:0] out_word;

  assign out_valid = stage_valid_q[CAL_STAGES-1];
  assign out_load  = out_valid && stage_last_q[CAL_STAGES-1];
  assign out_word  = stage_word_q[CAL_STAGES-1];

  assign out_valid_o = out_valid;
  assign out_load_o  = out_load;
  assign out_word_o  = out_word;
  assign out_fail_o  = stage_fail_q[CAL_STAGES-1];

  // --------------------------------------------------------------------------
  // Words seen in this crossing
  // --------------------------------------------------------------------------
  // A crossing cut short by a reset would leave stale words in the assembly
  // buffer, so words that were not calibrated load as zero, invalid towers.
  logic [ASM_WORDS-1:0] word_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_seen_q <= '0;
    end else if (out_load) begin
      word_seen_q <= '0;
    end else if (out_valid) begin
      for (int w = 0; w < ASM_WORDS; w++) begin
        if (out_word == WORD_IDX_W'(w)) begin
          word_seen_q[w] <= 1'b1;
        end
      end
    end
  end

  assign word_seen_o = word_seen_q;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  logic       tower_valid_q;
  xing_tag_t  tower_tag_q;
  lane_mask_t tower_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tower_valid_q <= 1'b0;
      tower_tag_q   <= '0;
      tower_fail_q  <= '0;
    end else begin
      tower_valid_q <= out_load;
      if (out_load) begin
        tower_tag_q  <= stage_tag_q[CAL_STAGES-1];
        tower_fail_q <= stage_fail_q[CAL_STAGES-1];
      end
    end
  end

  assign tower_valid_o = tower_valid_q;
  assign tower_tag_o   = tower_tag_q;
  assign tower_fail_o  = tower_fail_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(word_in_range_a, align_valid_i |-> align_word_i < WORD_IDX_W'(WORDS_PER_FRAME),
              clk_i, rst_ni)
  `DBK_ASSERT(last_is_word_8_a,
              align_valid_i |-> (align_last_i == (align_word_i == WORD_IDX_W'(LAST_WORD))), clk_i,
              rst_ni)
  `DBK_ASSERT(words_in_order_a, align_valid_i && align_word_i != '0 |-> $past(align_valid_i)
                                && $past(align_word_i) == align_word_i - 1'b1, clk_i, rst_ni)
  `DBK_ASSERT(complete_crossing_a, out_load |-> &word_seen_q, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(tower_valid_known_a, tower_valid_o, clk_i, rst_ni)

  `DBK_COVER(failed_lane_load_c, out_load && |stage_fail_q[CAL_STAGES-1], clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_tower_cal.sv : tower calibration, assembly and stream register
// ============================================================================

module dbk_tower_cal
  import dbk_pkg::*;
  import dbk_cal_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          align_valid_i,
    input  logic         [WORD_IDX_W-1:0] align_word_i,
    input  logic                          align_last_i,
    input  lane_word_t   [ NUM_LANES-1:0] align_data_i,
    input  lane_mask_t                    align_fail_i,
    input  xing_tag_t                     align_tag_i,
    input  logic                          cfg_commit_i,
    input  reg_req_t                      reg_req_i,
    output reg_rsp_t                      reg_rsp_o,
    output logic                          tower_valid_o,
    output tower_array_t                  towers_o,
    output xing_tag_t                     tower_tag_o,
    output lane_mask_t                    tower_fail_o
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam int CAL_STAGES = 3;
  localparam int LAST_WORD  = WORDS_PER_FRAME - 1;
  localparam int ASM_WORDS  = WORDS_PER_FRAME - 1;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Calibration table
  // --------------------------------------------------------------------------
  cal_table_t active;

  dbk_tower_cal_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_commit_i(cfg_commit_i),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .active_o    (active)
  );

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

  // --------------------------------------------------------------------------
  // Capture
  // --------------------------------------------------------------------------
  // The word select is decoded into a registered one-hot copy per lane, so the
  // table select of each lane is driven locally rather than from one input.
  logic [NUM_LANES-1:0][TOWERS_PER_WORD*SLOT_W-1:0] data_q;
  logic [NUM_LANES-1:0][       WORDS_PER_FRAME-1:0] word_hot_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      data_q[l] <= align_data_i[l][TOWERS_PER_WORD*SLOT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_hot_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int w = 0; w < WORDS_PER_FRAME; w++) begin
          word_hot_q[l][w] <= align_valid_i && align_word_i == WORD_IDX_W'(w);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per lane and slot: calibrate, assemble, load
  // --------------------------------------------------------------------------
  logic [ETA-1:0][PHI-1:0]           stream_valid_q;
  logic [ETA-1:0][PHI-1:0][ET_W-1:0] stream_em_q;
  logic [ETA-1:0][PHI-1:0][ET_W-1:0] stream_had_q;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar slot = 0; slot < TOWERS_PER_WORD; slot++) begin : g_slot

      // Table entries of this lane and slot, one per word
      cal_pair_t [WORDS_PER_FRAME-1:0]           slot_table;
      cal_pair_t                                 selected;
      logic      [     NUM_LAYERS-1:0][ET_W-1:0] value;
      logic      [     NUM_LAYERS-1:0]           masked;
      tower_t                                    fresh;

      for (genvar word = 0; word < WORDS_PER_FRAME; word++) begin : g_table
        localparam int T = tower_index(lane, word, slot);
        if (T < NUM_TOWERS) begin : g_used
          assign slot_table[word] = active[T];
        end else begin : g_unused
          assign slot_table[word] = '0;
        end
      end

      always_comb begin
        selected = '0;
        for (int w = 0; w < WORDS_PER_FRAME; w++) begin
          selected = selected | (slot_table[w] & {$bits(cal_pair_t) {word_hot_q[lane][w]}});
        end
      end

      for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer
        dbk_tower_cal_layer u_layer (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .raw_i   (data_q[lane][slot*SLOT_W+layer*RAW_W+:RAW_W]),
            .cal_i   (selected[layer]),
            .value_o (value[layer]),
            .masked_o(masked[layer])
        );
      end

      assign fresh.valid = !(&masked);
      assign fresh.had   = value[LAYER_HAD];
      assign fresh.em    = value[LAYER_EM];

      for (genvar word = 0; word < WORDS_PER_FRAME; word++) begin : g_word
        // verilog_format: off
        localparam int T       = tower_index(lane, word, slot);
        localparam int ETA_IDX = T % ETA;
        localparam int PHI_IDX = T / ETA;
        // verilog_format: on

        if (T < NUM_TOWERS) begin : g_tower
          tower_t source;
          logic   keep;

          // Assembly buffer, words 0 to 7 only
          if (word < ASM_WORDS) begin : g_asm
            tower_t asm_q;

            always_ff @(posedge clk_i) begin
              if (out_valid && out_word == WORD_IDX_W'(word)) begin
                asm_q <= fresh;
              end
            end

            assign source = asm_q;
            assign keep   = word_seen_q[word];
          end else begin : g_direct
            assign source = fresh;
            assign keep   = 1'b1;
          end

          // Stream register, valid bit reset and energies not
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              stream_valid_q[ETA_IDX][PHI_IDX] <= 1'b0;
            end else if (out_load) begin
              stream_valid_q[ETA_IDX][PHI_IDX] <=
                  source.valid && keep && !stage_fail_q[CAL_STAGES-1][lane];
            end
          end

          always_ff @(posedge clk_i) begin
            if (out_load) begin
              if (keep && !stage_fail_q[CAL_STAGES-1][lane]) begin
                stream_em_q[ETA_IDX][PHI_IDX]  <= source.em;
                stream_had_q[ETA_IDX][PHI_IDX] <= source.had;
              end else begin
                stream_em_q[ETA_IDX][PHI_IDX]  <= '0;
                stream_had_q[ETA_IDX][PHI_IDX] <= '0;
              end
            end
          end

          assign towers_o[ETA_IDX][PHI_IDX] = '{
                  valid: stream_valid_q[ETA_IDX][PHI_IDX],
                  had: stream_had_q[ETA_IDX][PHI_IDX],
                  em: stream_em_q[ETA_IDX][PHI_IDX]
              };
        end
      end
    end
  end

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

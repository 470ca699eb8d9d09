// ============================================================================
// dbk_tower_cal_select.sv : capture, table select and layer slices of a lane
// ============================================================================

module dbk_tower_cal_select
  import dbk_pkg::*;
  import dbk_cal_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        align_valid_i,
    input  logic      [            WORD_IDX_W-1:0]                      align_word_i,
    input  logic      [TOWERS_PER_WORD*SLOT_W-1:0]                      align_data_i,
    input  cal_pair_t [       WORDS_PER_FRAME-1:0][TOWERS_PER_WORD-1:0] table_i,
    output tower_t    [       TOWERS_PER_WORD-1:0]                      fresh_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Capture
  // --------------------------------------------------------------------------
  // The word select is decoded into a registered one-hot copy per lane, so the
  // table select of each lane is driven locally rather than from one input.
  logic [TOWERS_PER_WORD*SLOT_W-1:0] data_q;
  logic [       WORDS_PER_FRAME-1:0] word_hot_q;

  always_ff @(posedge clk_i) begin
    data_q <= align_data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_hot_q <= '0;
    end else begin
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        word_hot_q[w] <= align_valid_i && align_word_i == WORD_IDX_W'(w);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per slot: table select and calibration of both layers
  // --------------------------------------------------------------------------
  for (genvar slot = 0; slot < TOWERS_PER_WORD; slot++) begin : g_slot
    cal_pair_t                            selected;
    logic      [NUM_LAYERS-1:0][ET_W-1:0] value;
    logic      [NUM_LAYERS-1:0]           masked;

    always_comb begin
      selected = '0;
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        selected = selected | (table_i[w][slot] & {$bits(cal_pair_t) {word_hot_q[w]}});
      end
    end

    for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer
      dbk_tower_cal_layer u_layer (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .raw_i   (data_q[slot*SLOT_W+layer*RAW_W+:RAW_W]),
          .cal_i   (selected[layer]),
          .value_o (value[layer]),
          .masked_o(masked[layer])
      );
    end

    assign fresh_o[slot].valid = !(&masked);
    assign fresh_o[slot].had   = value[LAYER_HAD];
    assign fresh_o[slot].em    = value[LAYER_EM];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(word_in_frame_a, align_valid_i |-> align_word_i < WORD_IDX_W'(WORDS_PER_FRAME),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // Table masks of the word now at the output, indexed rather than decoded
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

  // Towers of an idle cycle see an all-zero calibration word
  logic [TOWERS_PER_WORD-1:0] fresh_valid;
  logic                       idle_out_of_range;

  always_comb begin
    idle_out_of_range = 1'b0;
    for (int s = 0; s < TOWERS_PER_WORD; s++) begin
      fresh_valid[s] = fresh_o[s].valid;
      idle_out_of_range |= !fresh_o[s].valid;
      idle_out_of_range |= fresh_o[s].em != '0 && fresh_o[s].em != ET_SAT;
      idle_out_of_range |= fresh_o[s].had != '0 && fresh_o[s].had != ET_SAT;
    end
  end
`endif

  `DBK_ASSERT(mask_follows_word_a,
              word_valid_q[OUTPUT_DELAY-1] |-> fresh_valid == ~word_masked_q[OUTPUT_DELAY-2],
              clk_i, rst_ni)
  `DBK_ASSERT(idle_reads_uncalibrated_a, !word_valid_q[OUTPUT_DELAY-1] |-> !idle_out_of_range,
              clk_i, rst_ni)

endmodule

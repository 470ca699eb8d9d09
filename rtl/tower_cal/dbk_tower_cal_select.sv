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
  `DBK_ASSERT(one_word_selected_a, $onehot0(word_hot_q), clk_i, rst_ni)

endmodule

// ============================================================================
// dbk_link_align.sv : crossing tags, read decision and aligned output
// ============================================================================

module dbk_link_align
  import dbk_pkg::*;
  import dbk_link_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          pb_active_i,
    input  logic                          pb_bcn_valid_i,
    input  logic         [     TAG_W-1:0] pb_bcn_i,
    input  logic                          xing_start_i,
    input  xing_tag_t                     xing_tag_i,
    input  logic         [ LATENCY_W-1:0] align_latency_i,
    input  lane_status_e                  lane_status_i  [NUM_LANES],
    output logic                          decide_o,
    output logic         [     TAG_W-1:0] expected_o,
    output logic                          read_en_o,
    output logic         [WORD_IDX_W-1:0] read_word_o,
    output logic                          align_valid_o,
    output logic         [WORD_IDX_W-1:0] align_word_o,
    output logic                          align_last_o,
    output lane_mask_t                    align_fail_o,
    output xing_tag_t                     align_tag_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Crossing tags
  // ==========================================================================
  // Tags wait in a ring while their crossing travels down the delay line. A
  // playback crossing-number pulse belongs to the crossing started in the same
  // cycle or, failing that, to the one started last.
  xing_tag_t                 tag_ring_q     [TAG_ENTRIES];
  logic      [    TAG_W-1:0] expected_ring_q[TAG_ENTRIES];
  logic      [TAG_IDX_W-1:0] tag_wr_q;
  logic      [TAG_IDX_W-1:0] pb_idx;
  logic                      tag_load_q;
  logic      [TAG_IDX_W-1:0] tag_load_idx_q;
  logic                      pb_load_q;
  logic      [TAG_IDX_W-1:0] pb_load_idx_q;
  logic      [    TAG_W-1:0] pb_load_bcn_q;

  assign pb_idx = xing_start_i ? tag_wr_q : tag_wr_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q       <= '0;
      tag_load_q     <= 1'b0;
      tag_load_idx_q <= '0;
      pb_load_q      <= 1'b0;
      pb_load_idx_q  <= '0;
      pb_load_bcn_q  <= '0;
    end else begin
      if (xing_start_i) begin
        tag_wr_q <= tag_wr_q + 1'b1;
      end
      tag_load_q     <= xing_start_i;
      tag_load_idx_q <= tag_wr_q;
      pb_load_q      <= 1'b0;
      if (pb_active_i && pb_bcn_valid_i) begin
        pb_load_q     <= 1'b1;
        pb_load_idx_q <= pb_idx;
        pb_load_bcn_q <= pb_bcn_i;
      end
    end
  end

  // The ring is written a cycle late, because xing_tag_i is registered at its
  // source and follows xing_start_i by one cycle. Playback numbers are delayed
  // with it and win over the tag. An entry is first read ALIGN_LATENCY -
  // DECISION_LEAD + 1 cycles after its start.
  always_ff @(posedge clk_i) begin
    if (tag_load_q) begin
      tag_ring_q[tag_load_idx_q]      <= xing_tag_i;
      expected_ring_q[tag_load_idx_q] <= xing_tag_i.bcn[TAG_W-1:0];
    end
    if (pb_load_q) begin
      expected_ring_q[pb_load_idx_q] <= pb_load_bcn_q;
    end
  end

  // ==========================================================================
  // Decision delay
  // ==========================================================================
  logic                        delay_valid_q     [DELAY_STAGES];
  logic                        delay_done_q      [DELAY_STAGES];
  logic        [TAG_IDX_W-1:0] delay_idx_q       [DELAY_STAGES];
  int unsigned                 tap;
  logic                        decide_q;
  logic        [    TAG_W-1:0] decide_expected_q;
  logic        [TAG_IDX_W-1:0] decide_idx_q;

  assign tap = int'(align_latency_i) - DECISION_LEAD;

  // A copy that raises ALIGN_LATENCY moves the tap down the line past crossings
  // that were decided at the old tap. The done flag travels with each crossing,
  // so that it is decided once.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < DELAY_STAGES; s++) begin
        delay_valid_q[s] <= 1'b0;
        delay_done_q[s]  <= 1'b0;
        delay_idx_q[s]   <= '0;
      end
      decide_q     <= 1'b0;
      decide_idx_q <= '0;
    end else begin
      delay_valid_q[0] <= xing_start_i;
      delay_done_q[0]  <= 1'b0;
      delay_idx_q[0]   <= tag_wr_q;
      for (int s = 1; s < DELAY_STAGES; s++) begin
        delay_valid_q[s] <= delay_valid_q[s-1];
        delay_done_q[s]  <= delay_done_q[s-1] || (delay_valid_q[s-1] && (tap == s - 1));
        delay_idx_q[s]   <= delay_idx_q[s-1];
      end
      decide_q     <= delay_valid_q[tap] && !delay_done_q[tap];
      decide_idx_q <= delay_idx_q[tap];
    end
  end

  always_ff @(posedge clk_i) begin
    decide_expected_q <= expected_ring_q[delay_idx_q[tap]];
  end

  assign decide_o   = decide_q;
  assign expected_o = decide_expected_q;

  // ==========================================================================
  // Read sequence
  // ==========================================================================
  // A decision that arrives before the previous read has finished restarts the
  // sequence. This happens only when the crossing phase or ALIGN_LATENCY moves.
  logic                  read_active_q;
  logic [WORD_IDX_W-1:0] read_word_q;
  logic [ TAG_IDX_W-1:0] read_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_word_q   <= '0;
      read_idx_q    <= '0;
    end else if (decide_q) begin
      read_active_q <= 1'b1;
      read_word_q   <= '0;
      read_idx_q    <= decide_idx_q;
    end else if (read_active_q) begin
      if (read_word_q == WORD_IDX_W'(LAST_WORD)) begin
        read_active_q <= 1'b0;
        read_word_q   <= '0;
      end else begin
        read_word_q <= read_word_q + 1'b1;
      end
    end
  end

  assign read_en_o   = read_active_q;
  assign read_word_o = read_word_q;

  // ==========================================================================
  // Aligned output
  // ==========================================================================
  lane_mask_t                  lane_fail;
  logic                        out_valid_q;
  logic       [WORD_IDX_W-1:0] out_word_q;
  logic                        out_last_q;
  lane_mask_t                  out_fail_q;
  xing_tag_t                   out_tag_q;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_fail[l] = (lane_status_i[l] != STATUS_GOOD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_word_q  <= '0;
      out_last_q  <= 1'b0;
      out_fail_q  <= '0;
    end else begin
      out_valid_q <= read_active_q;
      out_word_q  <= read_word_q;
      out_last_q  <= read_active_q && (read_word_q == WORD_IDX_W'(LAST_WORD));
      if (read_active_q && (read_word_q == WORD_IDX_W'(LAST_WORD))) begin
        out_fail_q <= lane_fail;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_active_q && (read_word_q == '0)) begin
      out_tag_q <= tag_ring_q[read_idx_q];
    end
  end

  assign align_valid_o = out_valid_q;
  assign align_word_o  = out_word_q;
  assign align_last_o  = out_last_q;
  assign align_fail_o  = out_fail_q;
  assign align_tag_o   = out_tag_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT(tap_in_line_a, tap < DELAY_STAGES, clk_i, rst_ni)
  `DBK_ASSERT(tag_loaded_before_read_a,
              delay_valid_q[tap] |-> !(tag_load_q && (tag_load_idx_q == delay_idx_q[tap])), clk_i,
              rst_ni)
  `DBK_ASSERT(read_follows_decision_a, decide_q |=> read_active_q && (read_word_q == '0), clk_i,
              rst_ni)
  `DBK_ASSERT(done_after_tap_a, delay_done_q[tap] |-> delay_valid_q[tap], clk_i, rst_ni)
  `DBK_COVER(playback_bcn_c, pb_active_i && pb_bcn_valid_i, clk_i, rst_ni)
  `DBK_COVER(second_decision_skipped_c, delay_valid_q[tap] && delay_done_q[tap], clk_i, rst_ni)

endmodule

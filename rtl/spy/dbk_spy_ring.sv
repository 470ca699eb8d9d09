// ============================================================================
// dbk_spy_ring.sv : spy ring, trigger and post-trigger count
// ============================================================================

module dbk_spy_ring
  import dbk_pkg::*;
#(
    parameter  int ENTRIES = 16,
    parameter  int POST_W  = 4,
    localparam int ROWS    = ENTRIES * WORDS_PER_FRAME,
    localparam int ROW_W   = $clog2(ROWS),
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands and trigger sources
    input logic              arm_i,
    input logic              trigger_i,
    input logic              accept_i,
    input logic [POST_W-1:0] post_i,

    // Recorded word stream
    input logic                  word_valid_i,
    input logic [WORD_IDX_W-1:0] word_i,
    input logic                  word_last_i,
    input logic                  crossing_hit_i,

    // RAM write and status
    output logic               write_o,
    output logic [  ROW_W-1:0] row_o,
    output logic               armed_o,
    output logic               triggered_o,
    output logic [ENTRY_W-1:0] oldest_o
);

  `include "dbk_assert.svh"

  localparam logic [ROW_W-1:0] LAST_BASE = ROW_W'(ROWS - WORDS_PER_FRAME);
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(ENTRIES - 1);

  logic               armed_q;
  logic               triggered_q;
  logic               recording_q;
  logic               pending_q;
  logic               wrapped_q;
  logic [ENTRY_W-1:0] entry_q;
  logic [  ROW_W-1:0] base_q;
  logic [ POST_W-1:0] post_q;
  logic               record_word;
  logic               crossing_end;
  logic               hit;
  logic               stop;

  // A crossing is recorded only from its word 0
  assign record_word  = word_valid_i && (recording_q || (armed_q && (word_i == '0)));
  assign crossing_end = record_word && word_last_i;
  assign hit          = pending_q || trigger_i || accept_i || crossing_hit_i;

  always_comb begin
    stop = 1'b0;
    if (crossing_end) begin
      if (!triggered_q) begin
        stop = hit && (post_i == '0);
      end else begin
        stop = (post_q == POST_W'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      triggered_q <= 1'b0;
      recording_q <= 1'b0;
      pending_q   <= 1'b0;
      wrapped_q   <= 1'b0;
      entry_q     <= '0;
      base_q      <= '0;
      post_q      <= '0;
    end else if (arm_i) begin
      armed_q     <= 1'b1;
      triggered_q <= 1'b0;
      recording_q <= 1'b0;
      pending_q   <= trigger_i;
      wrapped_q   <= 1'b0;
      entry_q     <= '0;
      base_q      <= '0;
    end else begin
      // Command and accept triggers count for the crossing being recorded
      if (armed_q && !triggered_q && (trigger_i || accept_i)) begin
        pending_q <= 1'b1;
      end

      if (record_word) begin
        recording_q <= !word_last_i;
      end

      if (crossing_end) begin
        pending_q <= 1'b0;
        entry_q   <= (entry_q == LAST_ENTRY) ? '0 : entry_q + 1'b1;
        base_q    <= (base_q == LAST_BASE) ? '0 : base_q + ROW_W'(WORDS_PER_FRAME);
        if (entry_q == LAST_ENTRY) begin
          wrapped_q <= 1'b1;
        end
        if (!triggered_q && hit) begin
          triggered_q <= 1'b1;
          post_q      <= post_i;
        end else if (triggered_q) begin
          post_q <= post_q - 1'b1;
        end
        if (stop) begin
          armed_q <= 1'b0;
        end
      end
    end
  end

  assign write_o     = record_word;
  assign row_o       = base_q + ROW_W'(word_i);
  assign armed_o     = armed_q;
  assign triggered_o = triggered_q;
  assign oldest_o    = wrapped_q ? entry_q : '0;

  `DBK_ASSERT(ring_row_in_range_a, write_o |-> int'(row_o) < ROWS, clk_i, rst_ni)
  // A crossing that starts early restarts the word sequence at word 0
  `DBK_ASSERT(ring_word_in_order_a,
              record_word && !word_last_i |=> !word_valid_i || (word_i == '0) || (word_i == $past
              (word_i) + 1'b1), clk_i, rst_ni)
  `DBK_ASSERT(ring_post_nonzero_when_triggered_a, armed_q && triggered_q |-> post_q != '0, clk_i,
              rst_ni)
  `DBK_ASSERT(ring_base_matches_entry_a, int'(base_q) == WORDS_PER_FRAME * int'(entry_q), clk_i,
              rst_ni)

endmodule

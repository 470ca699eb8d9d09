// ============================================================================
// dbk_lane_rx_chk.sv : frame slot and candidate word checks of a lane
// ============================================================================

module dbk_lane_rx_chk
  import dbk_pkg::*;
  import dbk_link_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          decide_i,
    input logic         [     TAG_W-1:0] expected_i,
    input logic                          enable_i,
    input lane_status_e                  status_i,
    input logic                          locked_i,
    input logic                          complete_locked_i,
    input logic                          keep_frame_i,
    input logic                          leave_locked_i,
    input logic                          deliver_i,
    input logic         [SLOT_IDX_W-1:0] sel_slot_i,
    input logic         [SLOT_IDX_W-1:0] write_slot_i,
    input logic         [     TAG_W-1:0] tag_i,
    input logic                          marker_match_i,
    input logic                          collect_i,
    input lane_word_t                    word1_i,
    input lane_word_t                    word2_i,
    input logic                          side_sel_i,
    input logic                          side_word1_i,
    input lane_word_t                    rdata_i
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Held frames
  // ==========================================================================
  // verilog_format: off
  localparam int STAMP_W    = 8;
  localparam int KEEP_SPAN  = NUM_SLOTS - 1;
  localparam int SIDE_WORDS = MARKER_WORDS - 1;
  // verilog_format: on

  logic                 keep;
  logic [  STAMP_W-1:0] kept_q;
  logic [NUM_SLOTS-1:0] alive_q;
  logic [  STAMP_W-1:0] stamp_q   [NUM_SLOTS];
  logic [    TAG_W-1:0] held_tag_q[NUM_SLOTS];
  logic [  STAMP_W-1:0] age       [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] dying;
  logic [NUM_SLOTS-1:0] match;
  logic [NUM_SLOTS-1:0] older;

  assign keep = keep_frame_i && !leave_locked_i;

  // A frame is held from its keep until it is delivered, until the third
  // later keep, or until the lane leaves LOCKED
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      age[s]   = kept_q - stamp_q[s];
      dying[s] = complete_locked_i && alive_q[s] && (age[s] == STAMP_W'(KEEP_SPAN));
      match[s] = alive_q[s] && (held_tag_q[s] == expected_i) && !dying[s];
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      older[s] = match[s] && (SLOT_IDX_W'(s) != sel_slot_i) && (age[s] >= age[sel_slot_i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q  <= '0;
      alive_q <= '0;
    end else if (leave_locked_i) begin
      alive_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (keep && (age[s] == STAMP_W'(KEEP_SPAN))) begin
          alive_q[s] <= 1'b0;
        end
      end
      if (deliver_i) begin
        alive_q[sel_slot_i] <= 1'b0;
      end
      if (keep) begin
        alive_q[write_slot_i]    <= 1'b1;
        stamp_q[write_slot_i]    <= kept_q;
        held_tag_q[write_slot_i] <= tag_i;
        kept_q                   <= kept_q + 1'b1;
      end
    end
  end

  // The slot delivered for a tag holds the oldest held frame of that tag,
  // and it is never delivered twice
  `DBK_ASSERT(deliver_held_frame_a, deliver_i |-> alive_q[sel_slot_i] && !dying[sel_slot_i], clk_i,
              rst_ni)
  `DBK_ASSERT(deliver_expected_tag_a, deliver_i |-> (held_tag_q[sel_slot_i] == expected_i), clk_i,
              rst_ni)
  `DBK_ASSERT(deliver_oldest_a, deliver_i |-> (older == '0), clk_i, rst_ni)
  `DBK_ASSERT(deliver_when_held_a, decide_i && locked_i && (match != '0) |-> deliver_i, clk_i,
              rst_ni)

  // ==========================================================================
  // Reads after a lock
  // ==========================================================================
  // From the lock to the first read that finds a held frame, the first
  // PRELOCK_READS reads that find none are unlocked crossings
  localparam int FREE_W = $clog2(PRELOCK_READS + 1);

  logic              held_read;
  logic              empty_read;
  logic              delivered_q;
  logic [FREE_W-1:0] free_reads_q;
  logic              prelock_window;

  assign held_read      = decide_i && locked_i && (match != '0);
  assign empty_read     = decide_i && locked_i && (match == '0);
  assign prelock_window = !delivered_q && (free_reads_q < FREE_W'(PRELOCK_READS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q  <= 1'b0;
      free_reads_q <= '0;
    end else if (!locked_i || leave_locked_i) begin
      delivered_q  <= 1'b0;
      free_reads_q <= '0;
    end else if (held_read) begin
      delivered_q <= 1'b1;
    end else if (empty_read && prelock_window) begin
      free_reads_q <= free_reads_q + 1'b1;
    end
  end

  `DBK_ASSERT(prelock_status_a,
              empty_read && enable_i |-> ((status_i == STATUS_UNLOCKED) == prelock_window), clk_i,
              rst_ni)
  `DBK_ASSERT(prelock_cleared_a, !locked_i |-> !delivered_q && (free_reads_q == '0), clk_i, rst_ni)
  `DBK_COVER(prelock_window_used_c, empty_read && (free_reads_q == FREE_W'(PRELOCK_READS - 1)),
             clk_i, rst_ni)

  // ==========================================================================
  // Candidate words
  // ==========================================================================
  lane_word_t found_q[SIDE_WORDS];
  lane_word_t side_q [SIDE_WORDS];

  // Words 0 and 1 at the marker, then with the kept candidate
  always_ff @(posedge clk_i) begin
    if (marker_match_i) begin
      found_q[0] <= word2_i;
      found_q[1] <= word1_i;
    end
    if (keep_frame_i && collect_i) begin
      side_q <= found_q;
    end
  end

  // Words 0 and 1 of a delivered candidate are the ones found at its marker
  `DBK_ASSERT(side_word_a, side_sel_i |-> (rdata_i == side_q[side_word1_i]), clk_i, rst_ni)

endmodule

bind dbk_lane_rx dbk_lane_rx_chk u_lane_rx_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .decide_i         (decide_i),
    .expected_i       (expected_i),
    .enable_i         (enable_i),
    .status_i         (status),
    .locked_i         (locked),
    .complete_locked_i(complete_locked),
    .keep_frame_i     (keep_frame),
    .leave_locked_i   (leave_locked),
    .deliver_i        (deliver),
    .sel_slot_i       (sel_slot),
    .write_slot_i     (wslot_q),
    .tag_i            (tag_q),
    .marker_match_i   (marker_match),
    .collect_i        (collect_q),
    .word1_i          (word1_q),
    .word2_i          (word2_q),
    .side_sel_i       (side_sel_q),
    .side_word1_i     (side_word1_q),
    .rdata_i          (rdata_o)
);

// ============================================================================
// dbk_readout_copy.sv : accept slots, window copy and RAM requests
// ============================================================================

module dbk_readout_copy
  import dbk_pkg::*;
  import dbk_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             rec_valid_i,
    input logic [SEQ_W-1:0] rec_seq_i,

    input logic               acc_valid_i,
    input logic [  SEQ_W-1:0] acc_seq_i,
    input logic [EVENT_W-1:0] acc_event_i,

    input logic [   SEQ_W-1:0] l1_latency_i,
    input logic [WINDOW_W-1:0] pre_i,
    input logic [WINDOW_W-1:0] post_i,

    output logic                    drop_o,
    output logic [DERAND_CNT_W-1:0] free_slots_o,
    output logic                    busy_o,

    output logic                 lb_en_o,
    output logic                 lb_we_o,
    output logic [LB_ADDR_W-1:0] lb_addr_o,
    input  logic [REC_TAG_W-1:0] lb_tag_i,

    output logic                     derand_en_o,
    output logic                     derand_we_o,
    output logic [DERAND_ADDR_W-1:0] derand_addr_o,

    input  logic                     ser_req_i,
    input  logic [DERAND_ADDR_W-1:0] ser_addr_i,
    output logic                     ser_grant_o,

    output logic                        push_o,
    output logic     [DERAND_IDX_W-1:0] push_slot_o,
    output ro_desc_t                    push_desc_o,

    input logic event_done_i,

    // Slot count of the serializer, read by the slot balance assertion only
    input logic [DERAND_CNT_W-1:0] queued_i
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Slot allocation
  // --------------------------------------------------------------------------
  logic                    slot_free;
  logic                    spaced;
  logic                    take;
  logic                    drop;
  logic [DERAND_CNT_W-1:0] free_d;
  logic [DERAND_CNT_W-1:0] free_q;
  logic                    busy_q;
  logic [DERAND_IDX_W-1:0] alloc_q;
  logic [      LOST_W-1:0] lost_q;
  logic [     PHASE_W-1:0] spacing_q;

  // A slot freed by the last word in the accept cycle is already available.
  // Only a phase move brings two accepts closer than a crossing, and the later
  // one is then dropped, so a running copy job is never restarted.
  assign slot_free = (free_q != '0) || event_done_i;
  assign spaced    = (spacing_q == '0);
  assign take      = acc_valid_i && slot_free && spaced;
  assign drop      = acc_valid_i && !take;
  assign free_d    = free_q - DERAND_CNT_W'(take) + DERAND_CNT_W'(event_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= DERAND_CNT_W'(DERAND_SLOTS);
      busy_q    <= 1'b0;
      alloc_q   <= '0;
      lost_q    <= '0;
      spacing_q <= '0;
    end else begin
      free_q <= free_d;
      busy_q <= (free_d < DERAND_CNT_W'(BUSY_FREE_SLOTS));
      if (take) begin
        alloc_q <= alloc_q + 1'b1;
        lost_q  <= '0;
      end else if (drop && (lost_q != '1)) begin
        lost_q <= lost_q + 1'b1;
      end
      if (take) begin
        spacing_q <= PHASE_W'(CROSSING_CYCLES - 1);
      end else if (!spaced) begin
        spacing_q <= spacing_q - 1'b1;
      end
    end
  end

  assign drop_o       = drop;
  assign free_slots_o = free_q;
  assign busy_o       = busy_q;

  // --------------------------------------------------------------------------
  // Copy job, one per accept
  // --------------------------------------------------------------------------
  logic                     job_active_q;
  logic [    LB_ADDR_W-1:0] job_row_q;
  logic [    REC_IDX_W-1:0] job_left_q;
  logic [    REC_IDX_W-1:0] job_index_q;
  logic [ DERAND_IDX_W-1:0] job_slot_q;
  logic [DERAND_ADDR_W-1:0] job_base_q;
  logic [     WINDOW_W-1:0] job_pre_q;
  logic [     WINDOW_W-1:0] job_post_q;
  logic [      EVENT_W-1:0] job_event_q;
  logic [       LOST_W-1:0] job_lost_q;
  logic [        BCN_W-1:0] job_bcn_q;
  logic [      ORBIT_W-1:0] job_orbit_q;
  logic [        SEQ_W-1:0] job_seq_q;

  logic                     lb_write;
  logic                     lb_read;

  logic                     copy_valid_q;
  logic [DERAND_ADDR_W-1:0] copy_addr_q;
  logic                     copy_header_q;
  logic                     copy_last_q;

  assign lb_write = rec_valid_i;
  assign lb_read  = job_active_q && (job_left_q != '0) && !rec_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q  <= 1'b0;
      job_left_q    <= '0;
      job_index_q   <= '0;
      copy_valid_q  <= 1'b0;
      copy_header_q <= 1'b0;
      copy_last_q   <= 1'b0;
    end else begin
      copy_valid_q <= lb_read;
      if (take) begin
        job_active_q <= 1'b1;
        job_left_q   <= REC_IDX_W'(pre_i) + REC_IDX_W'(post_i) + 1'b1;
        job_index_q  <= '0;
      end else begin
        if (copy_valid_q && copy_last_q) begin
          job_active_q <= 1'b0;
        end
        if (lb_read) begin
          job_left_q  <= job_left_q - 1'b1;
          job_index_q <= job_index_q + 1'b1;
        end
      end
      if (lb_read) begin
        copy_header_q <= (job_index_q == REC_IDX_W'(job_pre_q));
        copy_last_q   <= (job_left_q == REC_IDX_W'(1));
      end
    end
  end

  // The first row is q - L1_LATENCY - PRE, modulo the buffer depth
  always_ff @(posedge clk_i) begin
    if (take) begin
      job_row_q   <= acc_seq_i - l1_latency_i - LB_ADDR_W'(pre_i);
      job_slot_q  <= alloc_q;
      job_base_q  <= slot_first_row(alloc_q);
      job_pre_q   <= pre_i;
      job_post_q  <= post_i;
      job_event_q <= acc_event_i;
      job_lost_q  <= lost_q;
    end else if (lb_read) begin
      job_row_q <= job_row_q + 1'b1;
    end
    if (lb_read) begin
      copy_addr_q <= job_base_q + DERAND_ADDR_W'(job_index_q);
    end
    if (copy_valid_q && copy_header_q) begin
      job_bcn_q   <= lb_tag_i[REC_BCN_LSB+:BCN_W];
      job_orbit_q <= lb_tag_i[REC_ORBIT_LSB+:ORBIT_W];
      job_seq_q   <= lb_tag_i[REC_SEQ_LSB+:SEQ_W];
    end
  end

  // --------------------------------------------------------------------------
  // Latency buffer request, record writes first
  // --------------------------------------------------------------------------
  // The buffer takes this request on the falling edge. Keep it decoded from
  // registers and rec_valid_i alone, because it has half a cycle to settle.
  assign lb_en_o   = lb_write || lb_read;
  assign lb_we_o   = lb_write;
  assign lb_addr_o = lb_write ? LB_ADDR_W'(rec_seq_i) : job_row_q;

  // --------------------------------------------------------------------------
  // Descriptor of a copied event
  // --------------------------------------------------------------------------
  logic push;

  assign push = copy_valid_q && copy_last_q;

  always_comb begin
    push_desc_o.event_num = job_event_q;
    push_desc_o.lost      = job_lost_q;
    push_desc_o.pre       = job_pre_q;
    push_desc_o.post      = job_post_q;
    if (copy_header_q) begin
      push_desc_o.bcn   = lb_tag_i[REC_BCN_LSB+:BCN_W];
      push_desc_o.orbit = lb_tag_i[REC_ORBIT_LSB+:ORBIT_W];
      push_desc_o.seq   = lb_tag_i[REC_SEQ_LSB+:SEQ_W];
    end else begin
      push_desc_o.bcn   = job_bcn_q;
      push_desc_o.orbit = job_orbit_q;
      push_desc_o.seq   = job_seq_q;
    end
  end

  assign push_o      = push;
  assign push_slot_o = job_slot_q;

  // --------------------------------------------------------------------------
  // Derandomizer request, copy writes before serializer reads
  // --------------------------------------------------------------------------
  logic ser_grant;

  assign ser_grant     = ser_req_i && !copy_valid_q;
  assign derand_en_o   = copy_valid_q || ser_grant;
  assign derand_we_o   = copy_valid_q;
  assign derand_addr_o = copy_valid_q ? copy_addr_q : ser_addr_i;
  assign ser_grant_o   = ser_grant;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Each copy finishes before the next accept taken, which comes at least a
  // crossing later, so no read is ever lost
  `DBK_ASSERT(job_done_before_accept_a, take |-> !job_active_q, clk_i, rst_ni)

  // Copy writes belong to the running job
  `DBK_ASSERT(copy_in_job_a, copy_valid_q |-> job_active_q, clk_i, rst_ni)
  `DBK_ASSERT(last_copy_ends_job_a, copy_valid_q && copy_last_q |-> job_left_q == '0, clk_i, rst_ni)

  // Slot accounting
  `DBK_ASSERT(free_in_range_a, free_q <= DERAND_CNT_W'(DERAND_SLOTS), clk_i, rst_ni)
  `DBK_ASSERT(slots_balance_a, DERAND_SLOTS - int'(free_q) == int'(queued_i) + int'(job_active_q),
              clk_i, rst_ni)
  `DBK_ASSERT(event_done_has_slot_a, event_done_i |-> free_q < DERAND_CNT_W'(DERAND_SLOTS), clk_i,
              rst_ni)
  `DBK_ASSERT(busy_matches_a, busy_q == (free_q < DERAND_CNT_W'(BUSY_FREE_SLOTS)), clk_i, rst_ni)

  // Single ports
  `DBK_ASSERT(lb_one_access_a, !(lb_write && lb_read), clk_i, rst_ni)
  `DBK_ASSERT(derand_one_access_a, !(copy_valid_q && ser_grant), clk_i, rst_ni)

  `DBK_COVER(same_cycle_free_c, acc_valid_i && (free_q == '0) && event_done_i, clk_i, rst_ni)
  `DBK_COVER(drop_c, drop, clk_i, rst_ni)
  `DBK_COVER(close_accept_drop_c, acc_valid_i && slot_free && !spaced, clk_i, rst_ni)
  `DBK_COVER(busy_c, busy_q, clk_i, rst_ni)
  `DBK_COVER(write_delays_read_c, rec_valid_i && job_active_q && (job_left_q != '0), clk_i, rst_ni)

  `DBK_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(acc_known_a, acc_valid_i, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(rec_known_a, rec_valid_i, clk_i, rst_ni)

endmodule

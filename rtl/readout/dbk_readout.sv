// ============================================================================
// dbk_readout.sv : latency buffer, derandomizer and accept readout
// ============================================================================

module dbk_readout
  import dbk_pkg::*;
  import dbk_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                rec_valid_i,
    input record_t             rec_i,
    input logic    [SEQ_W-1:0] rec_seq_i,

    input logic               acc_valid_i,
    input logic [  SEQ_W-1:0] acc_seq_i,
    input logic [EVENT_W-1:0] acc_event_i,

    input  logic     cfg_commit_i,
    input  logic     cnt_clear_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic [WORD_W-1:0] ro_tdata_o,
    output logic              ro_tvalid_o,
    output logic              ro_tlast_o,
    input  logic              ro_tready_i,
    output logic              busy_o
);

  `include "dbk_assert.svh"

  localparam int LB_ADDR_W = $clog2(LATENCY_ROWS);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [       SEQ_W-1:0] l1_latency;
  logic [    WINDOW_W-1:0] pre;
  logic [    WINDOW_W-1:0] post;
  logic                    drop;
  logic                    event_done;
  logic [DERAND_CNT_W-1:0] free_q;
  logic                    busy_q;

  dbk_readout_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .cfg_commit_i(cfg_commit_i),
      .cnt_clear_i (cnt_clear_i),
      .drop_i      (drop),
      .event_done_i(event_done),
      .free_slots_i(free_q),
      .busy_i      (busy_q),
      .l1_latency_o(l1_latency),
      .pre_o       (pre),
      .post_o      (post)
  );

  // --------------------------------------------------------------------------
  // Slot allocation
  // --------------------------------------------------------------------------
  logic                    slot_free;
  logic                    spaced;
  logic                    take;
  logic [DERAND_CNT_W-1:0] free_d;
  logic [DERAND_IDX_W-1:0] alloc_q;
  logic [      LOST_W-1:0] lost_q;
  logic [     PHASE_W-1:0] spacing_q;

  // A slot freed by the last word in the accept cycle is already available.
  // Only a phase move brings two accepts closer than a crossing, and the later
  // one is then dropped, so a running copy job is never restarted.
  assign slot_free = (free_q != '0) || event_done;
  assign spaced    = (spacing_q == '0);
  assign take      = acc_valid_i && slot_free && spaced;
  assign drop      = acc_valid_i && !take;
  assign free_d    = free_q - DERAND_CNT_W'(take) + DERAND_CNT_W'(event_done);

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

  assign busy_o = busy_q;

  // --------------------------------------------------------------------------
  // Copy job, one per accept
  // --------------------------------------------------------------------------
  logic                        job_active_q;
  logic    [    LB_ADDR_W-1:0] job_row_q;
  logic    [    REC_IDX_W-1:0] job_left_q;
  logic    [    REC_IDX_W-1:0] job_index_q;
  logic    [ DERAND_IDX_W-1:0] job_slot_q;
  logic    [DERAND_ADDR_W-1:0] job_base_q;
  logic    [     WINDOW_W-1:0] job_pre_q;
  logic    [     WINDOW_W-1:0] job_post_q;
  logic    [      EVENT_W-1:0] job_event_q;
  logic    [       LOST_W-1:0] job_lost_q;
  logic    [        BCN_W-1:0] job_bcn_q;
  logic    [      ORBIT_W-1:0] job_orbit_q;
  logic    [        SEQ_W-1:0] job_seq_q;

  logic                        lb_write;
  logic                        lb_read;
  record_t                     lb_rdata;

  logic                        copy_valid_q;
  logic    [DERAND_ADDR_W-1:0] copy_addr_q;
  logic                        copy_header_q;
  logic                        copy_last_q;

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
        job_left_q   <= REC_IDX_W'(pre) + REC_IDX_W'(post) + 1'b1;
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
      job_row_q   <= acc_seq_i - l1_latency - LB_ADDR_W'(pre);
      job_slot_q  <= alloc_q;
      job_base_q  <= slot_first_row(alloc_q);
      job_pre_q   <= pre;
      job_post_q  <= post;
      job_event_q <= acc_event_i;
      job_lost_q  <= lost_q;
    end else if (lb_read) begin
      job_row_q <= job_row_q + 1'b1;
    end
    if (lb_read) begin
      copy_addr_q <= job_base_q + DERAND_ADDR_W'(job_index_q);
    end
    if (copy_valid_q && copy_header_q) begin
      job_bcn_q   <= lb_rdata[REC_BCN_LSB+:BCN_W];
      job_orbit_q <= lb_rdata[REC_ORBIT_LSB+:ORBIT_W];
      job_seq_q   <= lb_rdata[REC_SEQ_LSB+:SEQ_W];
    end
  end

  // --------------------------------------------------------------------------
  // Latency buffer
  // --------------------------------------------------------------------------
  dbk_ram_sp_staged #(
      .DEPTH(LATENCY_ROWS),
      .WIDTH(RECORD_W)
  ) u_latency_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (lb_write || lb_read),
      .we_i   (lb_write),
      .addr_i (lb_write ? LB_ADDR_W'(rec_seq_i) : job_row_q),
      .wdata_i(rec_i),
      .rdata_o(lb_rdata)
  );

  // --------------------------------------------------------------------------
  // Descriptor of a copied event
  // --------------------------------------------------------------------------
  logic     push;
  ro_desc_t push_desc;

  assign push = copy_valid_q && copy_last_q;

  always_comb begin
    push_desc.event_num = job_event_q;
    push_desc.lost      = job_lost_q;
    push_desc.pre       = job_pre_q;
    push_desc.post      = job_post_q;
    if (copy_header_q) begin
      push_desc.bcn   = lb_rdata[REC_BCN_LSB+:BCN_W];
      push_desc.orbit = lb_rdata[REC_ORBIT_LSB+:ORBIT_W];
      push_desc.seq   = lb_rdata[REC_SEQ_LSB+:SEQ_W];
    end else begin
      push_desc.bcn   = job_bcn_q;
      push_desc.orbit = job_orbit_q;
      push_desc.seq   = job_seq_q;
    end
  end

  // --------------------------------------------------------------------------
  // Derandomizer, copy writes before serializer reads
  // --------------------------------------------------------------------------
  logic                        ser_req;
  logic    [DERAND_ADDR_W-1:0] ser_addr;
  logic                        ser_grant;
  record_t                     derand_rdata;
  logic    [ DERAND_CNT_W-1:0] queued;

  assign ser_grant = ser_req && !copy_valid_q;

  dbk_ram_sp #(
      .DEPTH(DERAND_ROWS),
      .WIDTH(RECORD_W)
  ) u_derandomizer (
      .clk_i  (clk_i),
      .en_i   (copy_valid_q || ser_grant),
      .we_i   (copy_valid_q),
      .addr_i (copy_valid_q ? copy_addr_q : ser_addr),
      .wdata_i(lb_rdata),
      .rdata_o(derand_rdata)
  );

  dbk_readout_ser u_ser (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_slot_i (job_slot_q),
      .push_desc_i (push_desc),
      .rd_req_o    (ser_req),
      .rd_addr_o   (ser_addr),
      .rd_grant_i  (ser_grant),
      .rd_data_i   (derand_rdata),
      .ro_tdata_o  (ro_tdata_o),
      .ro_tvalid_o (ro_tvalid_o),
      .ro_tlast_o  (ro_tlast_o),
      .ro_tready_i (ro_tready_i),
      .event_done_o(event_done),
      .queued_o    (queued)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Each copy finishes before the next accept taken, which comes at least a
  // crossing later, so no read is ever lost
  `DBK_ASSERT(job_done_before_accept_a, take |-> !job_active_q, clk_i, rst_ni)

  // Slot accounting
  `DBK_ASSERT(free_in_range_a, free_q <= DERAND_CNT_W'(DERAND_SLOTS), clk_i, rst_ni)
  `DBK_ASSERT(slots_balance_a, DERAND_SLOTS - int'(free_q) == int'(queued) + int'(job_active_q),
              clk_i, rst_ni)
  `DBK_ASSERT(event_done_has_slot_a, event_done |-> free_q < DERAND_CNT_W'(DERAND_SLOTS), clk_i,
              rst_ni)
  `DBK_ASSERT(busy_matches_a, busy_q == (free_q < DERAND_CNT_W'(BUSY_FREE_SLOTS)), clk_i, rst_ni)

  // Single ports
  `DBK_ASSERT(lb_one_access_a, !(lb_write && lb_read), clk_i, rst_ni)
  `DBK_ASSERT(derand_one_access_a, !(copy_valid_q && ser_grant), clk_i, rst_ni)

  `DBK_COVER(same_cycle_free_c, acc_valid_i && (free_q == '0) && event_done, clk_i, rst_ni)
  `DBK_COVER(drop_c, drop, clk_i, rst_ni)
  `DBK_COVER(close_accept_drop_c, acc_valid_i && slot_free && !spaced, clk_i, rst_ni)
  `DBK_COVER(busy_c, busy_q, clk_i, rst_ni)
  `DBK_COVER(write_delays_read_c, rec_valid_i && job_active_q && (job_left_q != '0), clk_i, rst_ni)

  `DBK_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(acc_known_a, acc_valid_i, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(rec_known_a, rec_valid_i, clk_i, rst_ni)

endmodule

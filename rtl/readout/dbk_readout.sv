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

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [       SEQ_W-1:0] l1_latency;
  logic [    WINDOW_W-1:0] pre;
  logic [    WINDOW_W-1:0] post;
  logic                    drop;
  logic                    event_done;
  logic [DERAND_CNT_W-1:0] free_slots;

  dbk_readout_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .cfg_commit_i(cfg_commit_i),
      .cnt_clear_i (cnt_clear_i),
      .drop_i      (drop),
      .event_done_i(event_done),
      .free_slots_i(free_slots),
      .busy_i      (busy_o),
      .l1_latency_o(l1_latency),
      .pre_o       (pre),
      .post_o      (post)
  );

  // --------------------------------------------------------------------------
  // Slots, copy job and RAM requests
  // --------------------------------------------------------------------------
  logic                         lb_en;
  logic                         lb_we;
  logic     [    LB_ADDR_W-1:0] lb_addr;
  record_t                      lb_rdata;
  logic                         derand_en;
  logic                         derand_we;
  logic     [DERAND_ADDR_W-1:0] derand_addr;
  logic                         ser_req;
  logic     [DERAND_ADDR_W-1:0] ser_addr;
  logic                         ser_grant;
  logic                         push;
  logic     [ DERAND_IDX_W-1:0] push_slot;
  ro_desc_t                     push_desc;
  logic     [ DERAND_CNT_W-1:0] queued;

  dbk_readout_copy u_copy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rec_valid_i  (rec_valid_i),
      .rec_seq_i    (rec_seq_i),
      .acc_valid_i  (acc_valid_i),
      .acc_seq_i    (acc_seq_i),
      .acc_event_i  (acc_event_i),
      .l1_latency_i (l1_latency),
      .pre_i        (pre),
      .post_i       (post),
      .drop_o       (drop),
      .free_slots_o (free_slots),
      .busy_o       (busy_o),
      .lb_en_o      (lb_en),
      .lb_we_o      (lb_we),
      .lb_addr_o    (lb_addr),
      .lb_tag_i     (lb_rdata[REC_TAG_W-1:0]),
      .derand_en_o  (derand_en),
      .derand_we_o  (derand_we),
      .derand_addr_o(derand_addr),
      .ser_req_i    (ser_req),
      .ser_addr_i   (ser_addr),
      .ser_grant_o  (ser_grant),
      .push_o       (push),
      .push_slot_o  (push_slot),
      .push_desc_o  (push_desc),
      .event_done_i (event_done),
      .queued_i     (queued)
  );

  // --------------------------------------------------------------------------
  // Latency buffer and derandomizer
  // --------------------------------------------------------------------------
  // Record data goes straight between the RAMs, and the copy block sees only
  // the tag bits of word 0, so no 1792-bit bus passes through it.
  record_t derand_rdata;

  dbk_ram_sp_staged #(
      .DEPTH(LATENCY_ROWS),
      .WIDTH(RECORD_W)
  ) u_latency_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (lb_en),
      .we_i   (lb_we),
      .addr_i (lb_addr),
      .wdata_i(rec_i),
      .rdata_o(lb_rdata)
  );

  dbk_ram_sp #(
      .DEPTH(DERAND_ROWS),
      .WIDTH(RECORD_W)
  ) u_derandomizer (
      .clk_i  (clk_i),
      .en_i   (derand_en),
      .we_i   (derand_we),
      .addr_i (derand_addr),
      .wdata_i(lb_rdata),
      .rdata_o(derand_rdata)
  );

  // --------------------------------------------------------------------------
  // Descriptor queue and serializer
  // --------------------------------------------------------------------------
  dbk_readout_ser u_ser (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_slot_i (push_slot),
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
  `DBK_ASSERT_KNOWN(rec_seq_known_a, rec_valid_i ? rec_seq_i : '0, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(acc_fields_known_a, acc_valid_i ? {acc_seq_i, acc_event_i} : '0, clk_i, rst_ni)

endmodule

// ============================================================================
// readout_ser.sv : serializer outputs equal, read address when requested
// ============================================================================

module miter_top (
    input logic clk_i
);

  `include "ports.svh"

  (* anyseq *) logic rst_ni;
  logic              first_q = 1'b1;

  logic [ W_rd_addr_o-1:0] gold_rd_addr, gate_rd_addr;
  logic                    gold_rd_req, gate_rd_req;
  logic [W_ro_tdata_o-1:0] gold_tdata, gate_tdata;
  logic                    gold_tvalid, gate_tvalid;
  logic                    gold_tlast, gate_tlast;
  logic                    gold_done, gate_done;
  logic [  W_queued_o-1:0] gold_queued, gate_queued;

  miter u_miter (
      .in_clk_i         (clk_i),
      .in_rst_ni        (rst_ni),
      .gold_rd_req_o    (gold_rd_req),
      .gate_rd_req_o    (gate_rd_req),
      .gold_rd_addr_o   (gold_rd_addr),
      .gate_rd_addr_o   (gate_rd_addr),
      .gold_ro_tdata_o  (gold_tdata),
      .gate_ro_tdata_o  (gate_tdata),
      .gold_ro_tvalid_o (gold_tvalid),
      .gate_ro_tvalid_o (gate_tvalid),
      .gold_ro_tlast_o  (gold_tlast),
      .gate_ro_tlast_o  (gate_tlast),
      .gold_event_done_o(gold_done),
      .gate_event_done_o(gate_done),
      .gold_queued_o    (gold_queued),
      .gate_queued_o    (gate_queued)
  );

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // The derandomizer RAM takes the read address only with a granted request
  always_comb begin
    if (first_q) assume (!rst_ni);
    assert (gold_rd_req == gate_rd_req);
    assert (!gold_rd_req || (gold_rd_addr == gate_rd_addr));
    assert (gold_tdata == gate_tdata);
    assert (gold_tvalid == gate_tvalid);
    assert (gold_tlast == gate_tlast);
    assert (gold_done == gate_done);
    assert (gold_queued == gate_queued);
  end

endmodule

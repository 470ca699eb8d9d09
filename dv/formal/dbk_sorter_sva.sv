// ============================================================================
// dbk_sorter_sva.sv : sorter result checks, bound into dbk_sorter
// ============================================================================

module dbk_sorter_sva
  import dbk_pkg::*;
  import dbk_sort_rank_pkg::*;
#(
    parameter int BATCH       = EG_BATCH,
    parameter int NUM_BATCHES = CORE_GROUPS,
    parameter int NUM_OUT     = NUM_OBJECTS
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic               in_first_i,
    input obj_t [  BATCH-1:0] in_batch_i,
    input logic               out_valid_o,
    input obj_t [NUM_OUT-1:0] out_list_o
);

  `include "dbk_assert.svh"

  localparam int NUM_CAND = BATCH * NUM_BATCHES;
  localparam int DEPTH = 4;
  typedef obj_t [NUM_OUT-1:0] list_t;

  // Leading candidates in rank order
  function automatic list_t leading(input obj_t [NUM_CAND-1:0] cand);
    int rank;
    leading = '0;
    for (int i = 0; i < NUM_CAND; i++) begin
      rank = 0;
      for (int j = 0; j < NUM_CAND; j++) begin
        if (ranks_ahead(cand[j], j, cand[i], i)) begin
          rank++;
        end
      end
      if (cand[i].valid && (rank < NUM_OUT)) begin
        leading[rank] = cand[i];
      end
    end
  endfunction

  // Candidates of the crossing in progress, then the expected lists in order
  obj_t  [NUM_CAND-1:0] sva_cand_q;
  int                   sva_batch_q;
  list_t                sva_expected_q[DEPTH];
  int                   sva_wr_q;
  int                   sva_rd_q;
  int                   sva_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    obj_t [NUM_CAND-1:0] cand;
    int                  batch;
    if (!rst_ni) begin
      sva_batch_q <= NUM_BATCHES;
      sva_wr_q    <= 0;
      sva_rd_q    <= 0;
      sva_count_q <= 0;
    end else begin
      cand  = sva_cand_q;
      batch = in_first_i ? 0 : sva_batch_q;
      if (in_valid_i && (batch < NUM_BATCHES)) begin
        cand[batch*BATCH+:BATCH] = in_batch_i;
        sva_batch_q <= batch + 1;
        if (batch == NUM_BATCHES - 1) begin
          sva_expected_q[sva_wr_q] <= leading(cand);
          sva_wr_q <= (sva_wr_q + 1) % DEPTH;
        end
      end
      sva_cand_q <= cand;
      if (out_valid_o) begin
        sva_rd_q <= (sva_rd_q + 1) % DEPTH;
      end
      sva_count_q <= sva_count_q + ((in_valid_i && (batch == NUM_BATCHES - 1)) ? 1 : 0)
          - (out_valid_o ? 1 : 0);
    end
  end

  // One list per crossing, ordered and made of the leading candidates
  `DBK_ASSERT(sorter_list_per_crossing_a, out_valid_o |-> (sva_count_q > 0), clk_i, rst_ni)
  `DBK_ASSERT(sorter_leading_in_order_a, out_valid_o |-> (out_list_o == sva_expected_q[sva_rd_q]),
              clk_i, rst_ni)

endmodule

bind dbk_sorter dbk_sorter_sva #(
    .BATCH      (BATCH),
    .NUM_BATCHES(NUM_BATCHES),
    .NUM_OUT    (NUM_OUT)
) u_sorter_sva (.*);

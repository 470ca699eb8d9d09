// ============================================================================
// dbk_sorter.sv : fixed-latency partial sort of tile candidates
// ============================================================================

module dbk_sorter
  import dbk_pkg::*;
#(
    parameter int BATCH       = EG_BATCH,
    parameter int NUM_BATCHES = CORE_GROUPS,
    parameter int NUM_OUT     = NUM_OBJECTS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             in_valid_i,
    input logic             in_first_i,
    input obj_t [BATCH-1:0] in_batch_i,

    output logic               out_valid_o,
    output obj_t [NUM_OUT-1:0] out_list_o
);

  `include "dbk_assert.svh"

  // Each sorted batch keeps only the entries that can still reach the output
  localparam int KEEP = (BATCH < NUM_OUT) ? BATCH : NUM_OUT;
  localparam int MERGE_N = NUM_BATCHES * KEEP;
  localparam int KEY_W = OBJ_ET_W + 1;
  localparam int RANK_W = (BATCH > 1) ? $clog2(BATCH) : 1;
  localparam int MERGE_W = (MERGE_N > 1) ? $clog2(MERGE_N) : 1;
  localparam int COUNT_W = $clog2(NUM_BATCHES + 1);
  localparam int BATCH_PAIRS = (BATCH > 1) ? (BATCH * (BATCH - 1)) / 2 : 1;
  localparam int MERGE_PAIRS = (MERGE_N > 1) ? (MERGE_N * (MERGE_N - 1)) / 2 : 1;

  localparam int TREE_N = 2 ** $clog2((MERGE_N > BATCH) ? MERGE_N : BATCH);
  localparam int TREE_W = $clog2(TREE_N + 1);

  typedef logic [KEY_W-1:0] key_t;

  // Valid first, then E_T. Ties go to the lower index, which is the lower tile
  // index both inside a batch and between sorted batches of one crossing.
  function automatic key_t sort_key(input logic valid, input logic [OBJ_ET_W-1:0] et);
    return valid ? {1'b1, et} : '0;
  endfunction

  // Balanced adder tree, so the rank stage has log depth rather than a chain
  function automatic logic [TREE_W-1:0] count_ones(input logic [TREE_N-1:0] bits);
    logic [TREE_N-1:0][TREE_W-1:0] partial;
    for (int i = 0; i < TREE_N; i++) begin
      partial[i] = TREE_W'(bits[i]);
    end
    for (int step = 1; step < TREE_N; step = 2 * step) begin
      for (int i = 0; i + step < TREE_N; i = i + 2 * step) begin
        partial[i] = partial[i] + partial[i+step];
      end
    end
    return partial[0];
  endfunction

  // Bit of the pair (x, y), x < y, in an upper-triangle vector of n entries
  function automatic int pair_index(input int n, input int x, input int y);
    return x * n - (x * (x + 1)) / 2 + (y - x - 1);
  endfunction

  // ==========================================================================
  // Batch numbering
  // ==========================================================================
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] in_batch_number;

  assign in_batch_number = in_first_i ? '0 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= COUNT_W'(NUM_BATCHES);
    end else if (in_valid_i) begin
      count_q <= in_batch_number + 1'b1;
    end
  end

  // ==========================================================================
  // Batch stage 1: pairwise compare
  // ==========================================================================
  obj_t [BATCH-1:0] cmp_obj_q;
  logic [BATCH_PAIRS-1:0] cmp_win_d;
  // A one-candidate batch has no pairs, and its single placeholder bit is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BATCH_PAIRS-1:0] cmp_win_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmp_valid_q;
  logic [COUNT_W-1:0] cmp_number_q;

  if (BATCH == 1) begin : g_single
    assign cmp_win_d = '0;
  end

  for (genvar x = 0; x < BATCH; x++) begin : g_batch_row
    for (genvar y = x + 1; y < BATCH; y++) begin : g_batch_column
      assign cmp_win_d[pair_index(
          BATCH, x, y
      )] = sort_key(
          in_batch_i[x].valid, in_batch_i[x].et
      ) >= sort_key(
          in_batch_i[y].valid, in_batch_i[y].et
      );
    end
  end

  always_ff @(posedge clk_i) begin
    for (int x = 0; x < BATCH; x++) begin
      cmp_obj_q[x] <= in_batch_i[x].valid ? in_batch_i[x] : '0;
    end
    cmp_win_q    <= cmp_win_d;
    cmp_number_q <= in_batch_number;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= in_valid_i;
    end
  end

  // ==========================================================================
  // Batch stage 2: rank
  // ==========================================================================
  logic [BATCH-1:0][TREE_N-1:0] beaten;
  logic [BATCH-1:0][RANK_W-1:0] rank_d;
  logic [BATCH-1:0][RANK_W-1:0] rank_q;
  obj_t [BATCH-1:0] rank_obj_q;
  logic rank_valid_q;
  logic [COUNT_W-1:0] rank_number_q;

  for (genvar x = 0; x < BATCH; x++) begin : g_batch_rank
    for (genvar z = 0; z < TREE_N; z++) begin : g_bit
      if (z < x) begin : g_earlier
        assign beaten[x][z] = cmp_win_q[pair_index(BATCH, z, x)];
      end else if (z > x && z < BATCH) begin : g_later
        assign beaten[x][z] = !cmp_win_q[pair_index(BATCH, x, z)];
      end else begin : g_none
        assign beaten[x][z] = 1'b0;
      end
    end
    assign rank_d[x] = RANK_W'(count_ones(beaten[x]));
  end

  always_ff @(posedge clk_i) begin
    rank_q        <= rank_d;
    rank_obj_q    <= cmp_obj_q;
    rank_number_q <= cmp_number_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= cmp_valid_q;
    end
  end

  // ==========================================================================
  // Batch stage 3: place into the batch holding register
  // ==========================================================================
  obj_t [KEEP-1:0] sorted;
  obj_t [NUM_BATCHES-1:0][KEEP-1:0] hold_q;
  logic hold_last_q;

  for (genvar k = 0; k < KEEP; k++) begin : g_batch_slot
    always_comb begin
      sorted[k] = '0;
      for (int x = 0; x < BATCH; x++) begin
        sorted[k] = sorted[k] | ((int'(rank_q[x]) == k) ? rank_obj_q[x] : '0);
      end
    end
  end

  // Batch 0 of the next crossing can be written in the edge where the merge
  // samples these registers. That is safe because the merge takes the old value.
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NUM_BATCHES; b++) begin
      if (rank_valid_q && (int'(rank_number_q) == b)) begin
        hold_q[b] <= sorted;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_last_q <= 1'b0;
    end else begin
      hold_last_q <= rank_valid_q && (int'(rank_number_q) == NUM_BATCHES - 1);
    end
  end

  // ==========================================================================
  // Merge stage 1: compare across batches
  // ==========================================================================
  obj_t [MERGE_N-1:0] merge_in;
  obj_t [MERGE_N-1:0] mcmp_obj_q;
  logic [MERGE_PAIRS-1:0] mcmp_win_d;
  // Likewise when the whole crossing is one candidate
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MERGE_PAIRS-1:0] mcmp_win_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mcmp_valid_q;

  assign merge_in = hold_q;

  if (MERGE_N == 1) begin : g_single_merge
    assign mcmp_win_d = '0;
  end

  // Entries of one sorted batch are already in order, so their pairs are
  // constant and take no comparator.
  for (genvar x = 0; x < MERGE_N; x++) begin : g_merge_row
    for (genvar y = x + 1; y < MERGE_N; y++) begin : g_merge_column
      if ((x / KEEP) == (y / KEEP)) begin : g_same_batch
        assign mcmp_win_d[pair_index(MERGE_N, x, y)] = 1'b1;
      end else begin : g_other_batch
        assign mcmp_win_d[pair_index(
            MERGE_N, x, y
        )] = sort_key(
            merge_in[x].valid, merge_in[x].et
        ) >= sort_key(
            merge_in[y].valid, merge_in[y].et
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    mcmp_win_q <= mcmp_win_d;
    mcmp_obj_q <= merge_in;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcmp_valid_q <= 1'b0;
    end else begin
      mcmp_valid_q <= hold_last_q;
    end
  end

  // ==========================================================================
  // Merge stage 2: rank
  // ==========================================================================
  logic [MERGE_N-1:0][TREE_N-1:0] merge_beaten;
  logic [MERGE_N-1:0][MERGE_W-1:0] mrank_d;
  logic [MERGE_N-1:0][MERGE_W-1:0] mrank_q;
  obj_t [MERGE_N-1:0] mrank_obj_q;
  logic mrank_valid_q;

  for (genvar x = 0; x < MERGE_N; x++) begin : g_merge_rank
    for (genvar z = 0; z < TREE_N; z++) begin : g_bit
      if (z < x) begin : g_earlier
        assign merge_beaten[x][z] = mcmp_win_q[pair_index(MERGE_N, z, x)];
      end else if (z > x && z < MERGE_N) begin : g_later
        assign merge_beaten[x][z] = !mcmp_win_q[pair_index(MERGE_N, x, z)];
      end else begin : g_none
        assign merge_beaten[x][z] = 1'b0;
      end
    end
    assign mrank_d[x] = MERGE_W'(count_ones(merge_beaten[x]));
  end

  always_ff @(posedge clk_i) begin
    mrank_q     <= mrank_d;
    mrank_obj_q <= mcmp_obj_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrank_valid_q <= 1'b0;
    end else begin
      mrank_valid_q <= mcmp_valid_q;
    end
  end

  // ==========================================================================
  // Merge stage 3: output list
  // ==========================================================================
  obj_t [NUM_OUT-1:0] list_d;
  obj_t [NUM_OUT-1:0] list_q;
  logic out_valid_q;

  for (genvar k = 0; k < NUM_OUT; k++) begin : g_out_slot
    always_comb begin
      list_d[k] = '0;
      for (int x = 0; x < MERGE_N; x++) begin
        list_d[k] = list_d[k] | ((int'(mrank_q[x]) == k) ? mrank_obj_q[x] : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mrank_valid_q) begin
      list_q <= list_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= mrank_valid_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_list_o  = list_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [MERGE_N-1:0] rank_taken;

  for (genvar r = 0; r < MERGE_N; r++) begin : g_rank_check
    always_comb begin
      rank_taken[r] = 1'b0;
      for (int x = 0; x < MERGE_N; x++) begin
        rank_taken[r] = rank_taken[r] | (int'(mrank_q[x]) == r);
      end
    end
  end

  `DBK_ASSERT(first_has_valid_a, in_first_i |-> in_valid_i, clk_i, rst_ni)
  `DBK_ASSERT(batch_in_crossing_a,
              (in_valid_i && !in_first_i) |-> (count_q < COUNT_W'(NUM_BATCHES)), clk_i, rst_ni)
  `DBK_ASSERT(crossing_complete_a, in_first_i |-> (count_q == COUNT_W'(NUM_BATCHES)), clk_i, rst_ni)
  `DBK_ASSERT(merge_ranks_distinct_a, mrank_valid_q |-> (&rank_taken), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(out_list_known_a, out_valid_o ? out_list_o : '0, clk_i, rst_ni)

endmodule

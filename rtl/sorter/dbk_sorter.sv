// ============================================================================
// dbk_sorter.sv : fixed-latency partial sort of tile candidates
// ============================================================================

module dbk_sorter
  import dbk_pkg::*;
  import dbk_sorter_pkg::*;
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

  // --------------------------------------------------------------------------
  // Shape
  // --------------------------------------------------------------------------
  localparam int KEEP = min_int(BATCH, NUM_OUT);
  localparam int COUNT_W = $clog2(NUM_BATCHES + 1);
  localparam int NUMBER_W = width_of(NUM_BATCHES);
  localparam int POSITION_W = width_of(BATCH);
  localparam int INDEX_W = NUMBER_W + POSITION_W;
  localparam int SORT_WIRES = pow2_ceil(BATCH);
  localparam int DEPTH = tree_depth(NUM_BATCHES);
  localparam int TOTAL = sorter_levels(BATCH, NUM_BATCHES, NUM_OUT);
  localparam int LATENCY = sorter_latency(BATCH, NUM_BATCHES, NUM_OUT);

  localparam int BATCH_LEVELS = batch_depth(BATCH, NUM_OUT);
  localparam int BATCH_STAGES = (BATCH_LEVELS > 1) ? stages_between(0, BATCH_LEVELS - 1, TOTAL) : 0;
  localparam bit BATCH_END_STAGE = (BATCH_LEVELS > 0) && stage_after(BATCH_LEVELS - 1, TOTAL);

  // ==========================================================================
  // Batch numbering
  // ==========================================================================
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] in_batch_number;
  logic               in_last;

  assign in_batch_number = in_first_i ? '0 : count_q;
  assign in_last         = in_valid_i && (in_batch_number == COUNT_W'(NUM_BATCHES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= COUNT_W'(NUM_BATCHES);
    end else if (in_valid_i) begin
      count_q <= in_batch_number + 1'b1;
    end
  end

  // ==========================================================================
  // Batch network
  // ==========================================================================
  // One network sorts every batch in turn. Empty tiles are cleared here, so
  // stray field bits never reach a compare or the output.
  obj_t [SORT_WIRES-1:0]                 batch_obj;
  logic [SORT_WIRES-1:0][POSITION_W-1:0] batch_position;
  logic                                  sorted_valid;
  obj_t [      KEEP-1:0]                 sorted_obj;
  logic [      KEEP-1:0][POSITION_W-1:0] sorted_position;

  for (genvar i = 0; i < SORT_WIRES; i++) begin : g_clear
    if (i < BATCH) begin : g_tile
      assign batch_obj[i]      = in_batch_i[i].valid ? in_batch_i[i] : '0;
      assign batch_position[i] = in_batch_i[i].valid ? POSITION_W'(i) : '0;
    end else begin : g_pad
      assign batch_obj[i]      = '0;
      assign batch_position[i] = '0;
    end
  end

  dbk_sort_net #(
      .KIND   (NET_SORT),
      .WIRES  (SORT_WIRES),
      .REAL   (first_wires(BATCH)),
      .KEEP   (KEEP),
      .FIRST  (0),
      .TOTAL  (TOTAL),
      .INDEX_W(POSITION_W)
  ) u_batch_net (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (in_valid_i),
      .in_obj_i   (batch_obj),
      .in_index_i (batch_position),
      .valid_o    (sorted_valid),
      .out_obj_o  (sorted_obj),
      .out_index_o(sorted_position)
  );

  // ==========================================================================
  // Batch number alongside the network
  // ==========================================================================
  logic [COUNT_W-1:0] sorted_number;

  if (BATCH_STAGES == 0) begin : g_number_direct
    assign sorted_number = in_batch_number;
  end else begin : g_number_delay
    logic [BATCH_STAGES-1:0][COUNT_W-1:0] number_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        number_q <= '0;
      end else begin
        number_q[0] <= in_batch_number;
        for (int s = 1; s < BATCH_STAGES; s++) number_q[s] <= number_q[s-1];
      end
    end

    assign sorted_number = number_q[BATCH_STAGES-1];
  end

  // ==========================================================================
  // Sorted batches
  // ==========================================================================
  // Batch 0 of the next crossing may follow the last batch directly. It
  // overwrites its holding register at the earliest on the edge at which the
  // first tree stage samples the old contents.
  obj_t [NUM_BATCHES-1:0][KEEP-1:0]              leaf_obj;
  logic [NUM_BATCHES-1:0][KEEP-1:0][INDEX_W-1:0] leaf_index;
  logic                                          leaf_valid;

  for (genvar b = 0; b < NUM_BATCHES - 1; b++) begin : g_hold
    obj_t [KEEP-1:0]                 hold_obj_q;
    logic [KEEP-1:0][POSITION_W-1:0] hold_position_q;

    always_ff @(posedge clk_i) begin
      if (sorted_valid && (sorted_number == COUNT_W'(b))) begin
        hold_obj_q      <= sorted_obj;
        hold_position_q <= sorted_position;
      end
    end

    for (genvar k = 0; k < KEEP; k++) begin : g_entry
      assign leaf_obj[b][k]   = hold_obj_q[k];
      assign leaf_index[b][k] = {hold_obj_q[k].valid ? NUMBER_W'(b) : '0, hold_position_q[k]};
    end
  end

  if (BATCH_END_STAGE) begin : g_last_stage
    obj_t [KEEP-1:0]                 last_obj_q;
    logic [KEEP-1:0][POSITION_W-1:0] last_position_q;
    logic                            last_valid_q;

    always_ff @(posedge clk_i) begin
      last_obj_q      <= sorted_obj;
      last_position_q <= sorted_position;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_valid_q <= 1'b0;
      end else begin
        last_valid_q <= sorted_valid && (sorted_number == COUNT_W'(NUM_BATCHES - 1));
      end
    end

    for (genvar k = 0; k < KEEP; k++) begin : g_entry
      assign leaf_obj[NUM_BATCHES-1][k] = last_obj_q[k];
      assign leaf_index[NUM_BATCHES-1][k] = {
        last_obj_q[k].valid ? NUMBER_W'(NUM_BATCHES - 1) : '0, last_position_q[k]
      };
    end
    assign leaf_valid = last_valid_q;
  end else begin : g_last_direct
    for (genvar k = 0; k < KEEP; k++) begin : g_entry
      assign leaf_obj[NUM_BATCHES-1][k] = sorted_obj[k];
      assign leaf_index[NUM_BATCHES-1][k] = {
        sorted_obj[k].valid ? NUMBER_W'(NUM_BATCHES - 1) : '0, sorted_position[k]
      };
    end
    assign leaf_valid = sorted_valid && (sorted_number == COUNT_W'(NUM_BATCHES - 1));
  end

  // ==========================================================================
  // Merge tree
  // ==========================================================================
  // Level t holds ceil(NUM_BATCHES / 2^t) lists of list_length(t) entries.
  // A node without a right child merges with an all-empty list, so that every
  // node of a level has the same latency.
  obj_t [NUM_BATCHES-1:0][NUM_OUT-1:0]              tree_obj  [DEPTH+1]  /* verilator split_var */;
  logic [NUM_BATCHES-1:0][NUM_OUT-1:0][INDEX_W-1:0] tree_index[DEPTH+1]  /* verilator split_var */;
  logic                                             tree_valid[DEPTH+1]  /* verilator split_var */;

  for (genvar b = 0; b < NUM_BATCHES; b++) begin : g_leaf
    for (genvar k = 0; k < NUM_OUT; k++) begin : g_entry
      if (k < KEEP) begin : g_used
        assign tree_obj[0][b][k]   = leaf_obj[b][k];
        assign tree_index[0][b][k] = leaf_index[b][k];
      end else begin : g_unused
        assign tree_obj[0][b][k]   = '0;
        assign tree_index[0][b][k] = '0;
      end
    end
  end
  assign tree_valid[0] = leaf_valid;

  for (genvar t = 1; t <= DEPTH; t++) begin : g_tree
    localparam int LENGTH_IN = list_length(KEEP, NUM_OUT, t - 1);
    localparam int LENGTH = list_length(KEEP, NUM_OUT, t);
    localparam int SPAN = pow2_ceil(LENGTH);
    localparam int NODES_IN = (NUM_BATCHES + (1 << (t - 1)) - 1) >> (t - 1);
    localparam int NODES = (NUM_BATCHES + (1 << t) - 1) >> t;
    localparam int FIRST = levels_before(BATCH, NUM_OUT, t);
    localparam int LEVELS = merge_depth(BATCH, NUM_OUT, t);
    localparam bit END_STAGE = (LEVELS > 0) && stage_after(FIRST + LEVELS - 1, TOTAL);

    obj_t [NUM_BATCHES-1:0][NUM_OUT-1:0]              merged_obj;
    logic [NUM_BATCHES-1:0][NUM_OUT-1:0][INDEX_W-1:0] merged_index;
    logic [NUM_BATCHES-1:0]                           merged_valid;

    for (genvar j = 0; j < NUM_BATCHES; j++) begin : g_node
      if (j < NODES) begin : g_merge
        obj_t [2*SPAN-1:0]              node_obj;
        logic [2*SPAN-1:0][INDEX_W-1:0] node_index;

        for (genvar i = 0; i < SPAN; i++) begin : g_side
          if (i < LENGTH_IN) begin : g_list
            assign node_obj[i]   = tree_obj[t-1][2*j][i];
            assign node_index[i] = tree_index[t-1][2*j][i];
            if (2 * j + 1 < NODES_IN) begin : g_right
              assign node_obj[SPAN+i]   = tree_obj[t-1][2*j+1][i];
              assign node_index[SPAN+i] = tree_index[t-1][2*j+1][i];
            end else begin : g_no_right
              assign node_obj[SPAN+i]   = '0;
              assign node_index[SPAN+i] = '0;
            end
          end else begin : g_pad
            assign node_obj[i]        = '0;
            assign node_index[i]      = '0;
            assign node_obj[SPAN+i]   = '0;
            assign node_index[SPAN+i] = '0;
          end
        end

        obj_t [LENGTH-1:0]              result_obj;
        logic [LENGTH-1:0][INDEX_W-1:0] result_index;

        dbk_sort_net #(
            .KIND   (NET_MERGE),
            .WIRES  (2 * SPAN),
            .REAL   (merge_real(LENGTH_IN, LENGTH)),
            .KEEP   (LENGTH),
            .FIRST  (FIRST),
            .TOTAL  (TOTAL),
            .INDEX_W(INDEX_W)
        ) u_merge_net (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .valid_i    (tree_valid[t-1]),
            .in_obj_i   (node_obj),
            .in_index_i (node_index),
            .valid_o    (merged_valid[j]),
            .out_obj_o  (result_obj),
            .out_index_o(result_index)
        );

        for (genvar k = 0; k < NUM_OUT; k++) begin : g_entry
          if (k < LENGTH) begin : g_used
            assign merged_obj[j][k]   = result_obj[k];
            assign merged_index[j][k] = result_index[k];
          end else begin : g_unused
            assign merged_obj[j][k]   = '0;
            assign merged_index[j][k] = '0;
          end
        end
      end else begin : g_absent
        assign merged_obj[j]   = '0;
        assign merged_index[j] = '0;
        assign merged_valid[j] = 1'b0;
      end
    end

    `DBK_ASSERT(nodes_in_step_a,
                merged_valid == (merged_valid[0] ? NUM_BATCHES'((1 << NODES) - 1) : '0), clk_i,
                rst_ni)

    if (END_STAGE) begin : g_stage
      always_ff @(posedge clk_i) begin
        tree_obj[t]   <= merged_obj;
        tree_index[t] <= merged_index;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tree_valid[t] <= 1'b0;
        end else begin
          tree_valid[t] <= merged_valid[0];
        end
      end
    end else begin : g_through
      assign tree_obj[t]   = merged_obj;
      assign tree_index[t] = merged_index;
      assign tree_valid[t] = merged_valid[0];
    end
  end

  // ==========================================================================
  // Output list
  // ==========================================================================
  obj_t [NUM_OUT-1:0]              list_q;
  logic [NUM_OUT-1:0][INDEX_W-1:0] list_index_q;
  logic                            out_valid_q;

  always_ff @(posedge clk_i) begin
    if (tree_valid[DEPTH]) begin
      list_q       <= tree_obj[DEPTH][0];
      list_index_q <= tree_index[DEPTH][0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= tree_valid[DEPTH];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_list_o  = list_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [LATENCY-1:0] last_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen_q <= '0;
    end else begin
      last_seen_q <= LATENCY'({last_seen_q, in_last});
    end
  end

  // Exact tile order, with the tile index kept beside the list
  function automatic bit list_ordered(input obj_t [NUM_OUT-1:0] objs,
                                      input logic [NUM_OUT-1:0][INDEX_W-1:0] indices);
    for (int k = 0; k < NUM_OUT; k++) begin
      if (!objs[k].valid && objs[k] != '0) return 1'b0;
      if (k > 0 && objs[k].valid && !objs[k-1].valid) return 1'b0;
      if (k > 0 && objs[k].valid && {objs[k-1].et, ~indices[k-1]} <= {objs[k].et, ~indices[k]}) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `DBK_ASSERT(first_has_valid_a, in_first_i |-> in_valid_i, clk_i, rst_ni)
  `DBK_ASSERT(batch_in_crossing_a,
              (in_valid_i && !in_first_i) |-> (count_q < COUNT_W'(NUM_BATCHES)), clk_i, rst_ni)
  `DBK_ASSERT(crossing_complete_a, in_first_i |-> (count_q == COUNT_W'(NUM_BATCHES)), clk_i, rst_ni)
  `DBK_ASSERT(batch_net_in_step_a, sorted_valid |-> (sorted_number < COUNT_W'(NUM_BATCHES)), clk_i,
              rst_ni)
  `DBK_ASSERT(out_fixed_latency_a, out_valid_o == last_seen_q[LATENCY-1], clk_i, rst_ni)
  `DBK_ASSERT(out_list_ordered_a, out_valid_o |-> list_ordered(list_q, list_index_q), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(out_list_known_a, out_valid_o ? out_list_o : '0, clk_i, rst_ni)

endmodule

// ============================================================================
// fv_sorter.sv : port-level proof harness of the object sorter
// ============================================================================

module fv_sorter
  import dbk_pkg::*;
  import dbk_sort_rank_pkg::*;
#(
    parameter int BATCH       = 4,
    parameter int NUM_BATCHES = 2,
    parameter int NUM_OUT     = 3
) (
    input logic clk_i,

    // Free stimulus
    input logic             first_i,
    input logic             pick_i,
    input obj_t [BATCH-1:0] batch_i
);

  localparam int NUM_CAND = BATCH * NUM_BATCHES;
  localparam int COUNT_W = 8;
  localparam int GAP_W = 4;

  // ==========================================================================
  // Reset and crossing schedule: batches on consecutive cycles, one crossing
  // every nine cycles at most
  // ==========================================================================
  logic             init_q = 1'b1;
  logic [      7:0] step_q = '0;
  logic             rst_n;
  logic [GAP_W-1:0] since_q;
  logic [GAP_W-1:0] batch_q;
  logic             in_valid;
  logic             in_first;

  assign rst_n    = !init_q;
  assign in_first = first_i && rst_n && (since_q >= GAP_W'(CROSSING_CYCLES - 1));
  assign in_valid = in_first || (batch_q != '0);

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (step_q != '1) begin
      step_q <= step_q + 1'b1;
    end
    if (init_q) begin
      since_q <= GAP_W'(CROSSING_CYCLES - 1);
      batch_q <= '0;
    end else begin
      if (in_first) begin
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (in_first && (NUM_BATCHES > 1)) begin
        batch_q <= GAP_W'(1);
      end else if (batch_q != '0) begin
        batch_q <= (batch_q == GAP_W'(NUM_BATCHES - 1)) ? '0 : batch_q + 1'b1;
      end
    end
  end

  // E_T is limited to its low bits, which keeps ties frequent and the search
  // within reach of the solvers
  localparam int LOW_W = 3;

  always_comb begin
    for (int x = 0; x < BATCH; x++) begin
      assume (batch_i[x].et[OBJ_ET_W-1:LOW_W] == '0);
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic               out_valid;
  obj_t [NUM_OUT-1:0] out_list;

  dbk_sorter #(
      .BATCH      (BATCH),
      .NUM_BATCHES(NUM_BATCHES),
      .NUM_OUT    (NUM_OUT)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_batch_i (batch_i),
      .out_valid_o(out_valid),
      .out_list_o (out_list)
  );

  // ==========================================================================
  // Reference: the candidates of one picked crossing
  // ==========================================================================
  logic [ COUNT_W-1:0] in_count_q;
  logic [ COUNT_W-1:0] out_count_q;
  logic                picking;
  logic                picked_q;
  logic                capture_q;
  logic [ COUNT_W-1:0] picked_num_q;
  obj_t [NUM_CAND-1:0] cand_q;

  assign picking = in_first && pick_i && !picked_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      in_count_q  <= '0;
      out_count_q <= '0;
      picked_q    <= 1'b0;
      capture_q   <= 1'b0;
    end else begin
      if (in_first) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (out_valid) begin
        out_count_q <= out_count_q + 1'b1;
      end
      if (picking) begin
        picked_q     <= 1'b1;
        picked_num_q <= in_count_q;
        capture_q    <= (NUM_BATCHES > 1);
      end else if (capture_q && (batch_q == GAP_W'(NUM_BATCHES - 1))) begin
        capture_q <= 1'b0;
      end
      for (int b = 0; b < NUM_BATCHES; b++) begin
        if ((picking && (b == 0)) || (capture_q && (batch_q == GAP_W'(b)))) begin
          cand_q[b*BATCH+:BATCH] <= batch_i;
        end
      end
    end
  end

  // One candidate and one output slot are chosen by the solver and held, so
  // the proof covers every candidate and slot
  logic [7:0] focus_q;
  logic [7:0] slot_q;

  always_ff @(posedge clk_i) begin
    focus_q <= focus_q;
    slot_q  <= slot_q;
  end

  always_comb begin
    assume (focus_q < 8'(NUM_CAND));
    assume (slot_q < 8'(NUM_OUT));
  end

  // Rank of the chosen candidate (larger key first, lower index on a tie) and
  // the number of valid candidates
  obj_t focus;
  int   focus_rank;
  int   valid_count;

  obj_t slot_obj;

  always_comb begin
    focus    = '0;
    slot_obj = '0;
    for (int j = 0; j < NUM_CAND; j++) begin
      if (focus_q == 8'(j)) begin
        focus = cand_q[j];
      end
    end
    for (int k = 0; k < NUM_OUT; k++) begin
      if (slot_q == 8'(k)) begin
        slot_obj = out_list[k];
      end
    end
  end

  always_comb begin
    focus_rank  = 0;
    valid_count = 0;
    for (int j = 0; j < NUM_CAND; j++) begin
      if (ranks_ahead(cand_q[j], j, focus, int'(focus_q))) begin
        focus_rank++;
      end
      if (cand_q[j].valid) begin
        valid_count++;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic check;

  assign check = out_valid && picked_q && !capture_q && (out_count_q == picked_num_q);

  always_comb begin
    if (rst_n) begin
      // One output list per crossing
      if (out_valid) begin
        assert (out_count_q != in_count_q);
      end

      // Ordered by key
      if (out_valid) begin
        for (int k = 1; k < NUM_OUT; k++) begin
          assert (rank_key(out_list[k-1]) >= rank_key(out_list[k]));
        end
      end

      // The N leading candidates of the picked crossing, in order, and empty
      // slots past the last valid candidate
      for (int k = 0; k < NUM_OUT; k++) begin
        if (check && focus.valid && (focus_rank == k)) begin
          assert (out_list[k] == focus);
        end
      end
      if (check && (int'(slot_q) >= valid_count)) begin
        assert (slot_obj == '0);
      end
      cover (check);

      // Every assumption can still be met in the last step of the bound
      cover (check && (step_q == 8'(`FV_DEPTH - 1)));
    end
  end

endmodule

// ============================================================================
// tb_sorter_shape.sv : stimulus and reference check for one sorter
// ============================================================================

module tb_sorter_shape
  import dbk_pkg::*;
#(
    parameter int          BATCH         = EG_BATCH,
    parameter int          NUM_BATCHES   = CORE_GROUPS,
    parameter int          NUM_OUT       = NUM_OBJECTS,
    parameter int          NUM_CROSSINGS = 400,
    parameter int unsigned SEED          = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  int   cycle_i,
    input  logic started_i,
    output logic done_o,
    output int   errors_o,
    output int   checked_o
);

  // Latency that dbk_top relies on, from the cycle of the last batch to out_valid_o
  localparam int LATENCY = dbk_sorter_pkg::sorter_latency(BATCH, NUM_BATCHES, NUM_OUT);
  localparam int NUM_CAND = BATCH * NUM_BATCHES;
  localparam int NUM_MODES = 9;

  typedef enum int {
    MODE_RANDOM,
    MODE_TIES,
    MODE_SPARSE,
    MODE_EMPTY,
    MODE_EQUAL,
    MODE_FULL,
    MODE_EXTREME,
    MODE_DIRTY_EMPTY,
    MODE_LAST_ONLY
  } mode_e;

  logic               in_valid;
  logic               in_first;
  obj_t [  BATCH-1:0] in_batch;
  logic               out_valid;
  obj_t [NUM_OUT-1:0] out_list;

  dbk_sorter #(
      .BATCH      (BATCH),
      .NUM_BATCHES(NUM_BATCHES),
      .NUM_OUT    (NUM_OUT)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_batch_i (in_batch),
      .out_valid_o(out_valid),
      .out_list_o (out_list)
  );

  // Network shape for the record
  initial begin
    $display("shape %0dx%0d->%0d: %0d compare levels, %0d batch levels, %0d compares, latency %0d",
             BATCH, NUM_BATCHES, NUM_OUT, dbk_sorter_pkg::sorter_levels(BATCH, NUM_BATCHES, NUM_OUT
             ), dbk_sorter_pkg::batch_depth(BATCH, NUM_OUT), dbk_sorter_pkg::sorter_compares(
             BATCH, NUM_BATCHES, NUM_OUT), LATENCY);
  end

  // ==========================================================================
  // Reference sort
  // ==========================================================================
  obj_t candidates[NUM_CAND];

  function automatic bit beats(input obj_t a, input int ia, input obj_t b, input int ib);
    if (a.valid != b.valid) return a.valid;
    if (!a.valid) return ia < ib;
    if (a.et != b.et) return a.et > b.et;
    return ia < ib;
  endfunction

  function automatic void reference_sort(output obj_t expected[NUM_OUT]);
    bit taken[NUM_CAND];
    for (int t = 0; t < NUM_CAND; t++) taken[t] = 0;
    for (int k = 0; k < NUM_OUT; k++) begin
      int best;
      best = -1;
      for (int t = 0; t < NUM_CAND; t++) begin
        if (!taken[t] && (best < 0 || beats(candidates[t], t, candidates[best], best))) begin
          best = t;
        end
      end
      expected[k] = '0;
      if (best >= 0) begin
        taken[best] = 1;
        if (candidates[best].valid) expected[k] = candidates[best];
      end
    end
  endfunction

  // ==========================================================================
  // Candidate generation
  // ==========================================================================
  function automatic obj_t random_object(input mode_e mode, input logic [OBJ_ET_W-1:0] common);
    obj_t obj;
    int unsigned roll;
    obj       = '0;
    obj.eta   = OBJ_ETA_W'($urandom);
    obj.phi   = OBJ_PHI_W'($urandom);
    obj.iso   = 1'($urandom);
    obj.sat   = 1'($urandom);
    obj.valid = 1'b1;
    obj.et    = OBJ_ET_W'($urandom);
    roll      = $urandom_range(99);
    case (mode)
      MODE_RANDOM: if (roll < 30) obj = '0;
      MODE_TIES: begin
        obj.et = OBJ_ET_W'($urandom_range(3));
        if (roll < 40) obj = '0;
      end
      MODE_SPARSE: if (roll < 90) obj = '0;
      MODE_EMPTY: obj = '0;
      MODE_EQUAL: obj.et = common;
      MODE_FULL: obj.et = OBJ_ET_W'($urandom_range(1, 300));
      MODE_LAST_ONLY: obj = '0;
      MODE_EXTREME: begin
        obj.et = (roll < 40) ? OBJ_ET_MAX : ((roll < 80) ? '0 : OBJ_ET_W'($urandom_range(2)));
        if ($urandom_range(9) == 0) obj = '0;
      end
      default: begin
        // Empty tiles with stray field bits must still sort last and read as zero
        if (roll < 50) begin
          obj.valid = 1'b0;
          obj.reserved = 4'($urandom);
        end
      end
    endcase
    return obj;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  typedef struct {
    int   cycle;
    obj_t list[NUM_OUT];
  } expect_t;

  expect_t pending          [$];
  int      last_batch_cycle;
  bit      driving_done;

  initial begin
    in_valid     = 1'b0;
    in_first     = 1'b0;
    in_batch     = '0;
    driving_done = 1'b0;
    void'($urandom(SEED));

    @(negedge clk_i);
    while (!rst_ni) @(negedge clk_i);

    for (int n = 0; n < NUM_CROSSINGS; n++) begin
      mode_e mode;
      int slot[NUM_BATCHES];
      logic [OBJ_ET_W-1:0] common;
      bit aborted;

      mode   = mode_e'(n % NUM_MODES);
      common = ((n / NUM_MODES) % 2 == 1) ? OBJ_ET_MAX : OBJ_ET_W'($urandom_range(0, 40));
      for (int t = 0; t < NUM_CAND; t++) candidates[t] = random_object(mode, common);

      // One valid tile, somewhere in the last batch
      if (mode == MODE_LAST_ONLY) begin
        candidates[NUM_CAND-1-$urandom_range(BATCH-1)] = random_object(MODE_FULL, common);
      end

      // Batches on consecutive cycles, with single idle cycles between them, or
      // spread so that the last one comes just before the next crossing
      slot[0] = 0;
      for (int b = 1; b < NUM_BATCHES; b++) begin
        slot[b] = slot[b-1] + 1 + ((n % 3 == 2) ? int'($urandom_range(1)) : 0);
        if (n % 5 == 4) slot[b] = (b * (CROSSING_CYCLES - 1)) / (NUM_BATCHES - 1);
      end

      aborted = 0;
      for (int t = 0; t < CROSSING_CYCLES; t++) begin
        in_valid = 1'b0;
        in_first = 1'b0;
        in_batch = '0;
        for (int b = 0; b < NUM_BATCHES; b++) begin
          if (slot[b] == t) begin
            in_valid = 1'b1;
            in_first = (b == 0);
            for (int i = 0; i < BATCH; i++) in_batch[i] = candidates[b*BATCH+i];
            if (b == NUM_BATCHES - 1) begin
              expect_t entry;
              entry.cycle = cycle_i + LATENCY;
              reference_sort(entry.list);
              pending.push_back(entry);
            end
          end
        end
        @(negedge clk_i);
        if (!rst_ni) begin
          aborted = 1;
          break;
        end
      end

      if (aborted) begin
        in_valid = 1'b0;
        in_first = 1'b0;
        while (!rst_ni) @(negedge clk_i);
        @(negedge clk_i);
      end
    end

    in_valid = 1'b0;
    in_first = 1'b0;
    repeat (LATENCY + CROSSING_CYCLES) @(negedge clk_i);
    driving_done = 1'b1;
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================
  int errors;
  int checked;

  initial begin
    errors  = 0;
    checked = 0;
  end

  always @(posedge clk_i) begin
    if (!started_i) begin
      pending.delete();
    end else if (!rst_ni) begin
      pending.delete();
      if (out_valid === 1'b1) begin
        errors++;
        $display("ERROR sorter %0dx%0d->%0d: out_valid_o in reset at cycle %0d", BATCH,
                 NUM_BATCHES, NUM_OUT, cycle_i);
      end
    end else if (out_valid !== 1'b0) begin
      if (pending.size() == 0) begin
        errors++;
        $display("ERROR sorter %0dx%0d->%0d: unexpected out_valid_o at cycle %0d", BATCH,
                 NUM_BATCHES, NUM_OUT, cycle_i);
      end else begin
        expect_t entry;
        entry = pending.pop_front();
        if (entry.cycle != cycle_i) begin
          errors++;
          $display("ERROR sorter %0dx%0d->%0d: list at cycle %0d, expected cycle %0d", BATCH,
                   NUM_BATCHES, NUM_OUT, cycle_i, entry.cycle);
        end
        for (int k = 0; k < NUM_OUT; k++) begin
          if (out_list[k] !== entry.list[k]) begin
            errors++;
            if (errors < 20) begin
              $display("ERROR sorter %0dx%0d->%0d: cycle %0d slot %0d got %h expected %h", BATCH,
                       NUM_BATCHES, NUM_OUT, cycle_i, k, out_list[k], entry.list[k]);
            end
          end
        end
        checked++;
      end
    end else if (pending.size() > 0 && pending[0].cycle < cycle_i) begin
      errors++;
      $display("ERROR sorter %0dx%0d->%0d: list due at cycle %0d missing", BATCH, NUM_BATCHES,
               NUM_OUT, pending[0].cycle);
      void'(pending.pop_front());
    end
  end

  assign done_o    = driving_done && (pending.size() == 0);
  assign errors_o  = errors;
  assign checked_o = checked;

endmodule

// ============================================================================
// tb_sorter_sizes.sv : sorter shapes of one build against the reference
// ============================================================================

// The build shapes come first (jet, then cluster), then other object counts
// and batches that the build does not have. The shape arrays keep the size
// MAX_SHAPES, because Verilator sizes an array parameter from the default of
// a size parameter even where the size is overridden. Entries past NUM_SHAPES
// are not used.
module tb_sorter_sizes #(
    parameter int BUILD_ETA                 = 4,
    parameter int BUILD_PHI                 = 8,
    parameter int BUILD_OBJECTS             = 8,
    parameter int NUM_CROSSINGS             = 300,
    parameter int RESET_GAP                 = 700,
    parameter int RESET_CYCLES              = 2,
    parameter int WATCHDOG                  = 30000,
    parameter int NUM_SHAPES                = 8,
    parameter int MAX_SHAPES                = 16,
    parameter int SHAPE_BATCH  [MAX_SHAPES] = '{default: 1},
    parameter int SHAPE_BATCHES[MAX_SHAPES] = '{default: 1},
    parameter int SHAPE_OUT    [MAX_SHAPES] = '{default: 8},
    parameter int SHAPE_SEED   [MAX_SHAPES] = '{default: 1}
);
  import dbk_pkg::*;

  logic clk;
  logic rst_n;
  logic started;
  int cycle;

  logic [NUM_SHAPES-1:0] done;
  int errors[NUM_SHAPES];
  int checked[NUM_SHAPES];

  // The first edge comes after reset has been asserted
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Shape count
  // ==========================================================================
  // Stop at elaboration, because the shape loop would index the arrays past
  // their end.
  if (NUM_SHAPES > MAX_SHAPES) begin : g_too_many_shapes
    $fatal(1, "TEST FAILED: %0d shapes, at most %0d", NUM_SHAPES, MAX_SHAPES);
  end

  // ==========================================================================
  // Shapes
  // ==========================================================================
  for (genvar s = 0; s < NUM_SHAPES; s++) begin : g_shape
    tb_sorter_shape #(
        .BATCH        (SHAPE_BATCH[s]),
        .NUM_BATCHES  (SHAPE_BATCHES[s]),
        .NUM_OUT      (SHAPE_OUT[s]),
        .NUM_CROSSINGS(NUM_CROSSINGS),
        .SEED         (SHAPE_SEED[s])
    ) u_shape (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .cycle_i  (cycle),
        .started_i(started),
        .done_o   (done[s]),
        .errors_o (errors[s]),
        .checked_o(checked[s])
    );
  end

  // ==========================================================================
  // Reset sequence and result
  // ==========================================================================
  // A second reset lands in the middle of traffic.
  initial begin
    int total_errors;
    int min_checked;

    rst_n   = 1'b1;
    started = 1'b0;
    #1 rst_n = 1'b0;
    started = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    repeat (RESET_GAP) @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    while (!(&done) && cycle < WATCHDOG) @(posedge clk);

    total_errors = 0;
    min_checked  = 1 << 30;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      total_errors += errors[s];
      if (checked[s] < min_checked) min_checked = checked[s];
      $display("shape %0d: %0d lists checked, %0d errors", s, checked[s], errors[s]);
    end

    // Build sizes that the package gives
    if (CORE_ETA != BUILD_ETA || CORE_PHI != BUILD_PHI || NUM_OBJECTS != BUILD_OBJECTS
        || SHAPE_BATCH[0] != JET_BATCH || SHAPE_BATCH[1] != EG_BATCH
        || SHAPE_BATCHES[0] != CORE_GROUPS || SHAPE_BATCHES[1] != CORE_GROUPS) begin
      $display("TEST FAILED: build is %0dx%0d with %0d objects, not %0dx%0d with %0d", CORE_ETA,
               CORE_PHI, NUM_OBJECTS, BUILD_ETA, BUILD_PHI, BUILD_OBJECTS);
      $fatal(1);
    end else if (!(&done)) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end else if (total_errors != 0 || min_checked == 0) begin
      $display("TEST FAILED: %0d errors, fewest lists checked %0d", total_errors, min_checked);
      $fatal(1);
    end
    $display("jet batch %0d, cluster batch %0d, %0d batches", JET_BATCH, EG_BATCH, CORE_GROUPS);
    $display("TEST PASSED: %0d shapes, at least %0d lists each", NUM_SHAPES, min_checked);
    $finish;
  end

endmodule

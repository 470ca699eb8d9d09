// ============================================================================
// tb_sorter_sizes.sv : sorter shapes of one build against the reference
// ============================================================================

// The build shapes come first (jet, then cluster), then other object counts
// and batches that the build does not have.
module tb_sorter_sizes #(
    parameter int BUILD_ETA                  = 4,
    parameter int BUILD_PHI                  = 8,
    parameter int BUILD_OBJECTS              = 8,
    parameter int NUM_SHAPES                 = 8,
    parameter int SHAPE_BATCH   [NUM_SHAPES] = '{default: 1},
    parameter int SHAPE_BATCHES [NUM_SHAPES] = '{default: 1},
    parameter int SHAPE_OUT     [NUM_SHAPES] = '{default: 8},
    parameter int SHAPE_SEED    [NUM_SHAPES] = '{default: 1}
);
  import dbk_pkg::*;

  localparam int WATCHDOG = 30000;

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
  // Shapes
  // ==========================================================================
  for (genvar s = 0; s < NUM_SHAPES; s++) begin : g_shape
    tb_sorter_shape #(
        .BATCH        (SHAPE_BATCH[s]),
        .NUM_BATCHES  (SHAPE_BATCHES[s]),
        .NUM_OUT      (SHAPE_OUT[s]),
        .NUM_CROSSINGS(300),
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

    repeat (700) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    while (!(&done) && cycle < WATCHDOG) @(posedge clk);

    total_errors = 0;
    min_checked  = 1 << 30;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      total_errors += errors[s];
      if (checked[s] < min_checked) min_checked = checked[s];
      $display("shape %0d: %0d lists checked, %0d errors", s, checked[s], errors[s]);
    end

    // The build shapes must be the ones the package gives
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
    $display("TEST PASSED: jet batch %0d, cluster batch %0d, %0d batches, %0d shapes", JET_BATCH,
             EG_BATCH, CORE_GROUPS, NUM_SHAPES);
    $finish;
  end

endmodule

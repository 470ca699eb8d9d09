// ============================================================================
// tb_sorter_small.sv : sorter unit test at the 4x8 reduced build
// ============================================================================

module tb_sorter_small;
  import dbk_pkg::*;

  localparam int NUM_SHAPES = 2;
  localparam int WATCHDOG = 20000;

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
  // Shapes of the reduced build
  // ==========================================================================
  tb_sorter_shape #(
      .BATCH        (JET_BATCH),
      .NUM_BATCHES  (CORE_GROUPS),
      .NUM_OUT      (NUM_OBJECTS),
      .NUM_CROSSINGS(300),
      .SEED         (21)
  ) u_jet (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[0]),
      .errors_o (errors[0]),
      .checked_o(checked[0])
  );

  tb_sorter_shape #(
      .BATCH        (EG_BATCH),
      .NUM_BATCHES  (CORE_GROUPS),
      .NUM_OUT      (NUM_OBJECTS),
      .NUM_CROSSINGS(300),
      .SEED         (22)
  ) u_eg (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[1]),
      .errors_o (errors[1]),
      .checked_o(checked[1])
  );

  // ==========================================================================
  // Reset sequence and result
  // ==========================================================================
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

    // The build defines must have reached the package
    if (CORE_ETA != 4 || CORE_PHI != 8 || NUM_OBJECTS != 8) begin
      $display("TEST FAILED: build is %0dx%0d with %0d objects, not 4x8 with 8", CORE_ETA,
               CORE_PHI, NUM_OBJECTS);
      $fatal(1);
    end else if (!(&done)) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end else if (total_errors != 0 || min_checked == 0) begin
      $display("TEST FAILED: %0d errors, fewest lists checked %0d", total_errors, min_checked);
      $fatal(1);
    end
    $display("TEST PASSED: jet batch %0d, cluster batch %0d, %0d batches, %0d outputs", JET_BATCH,
             EG_BATCH, CORE_GROUPS, NUM_OBJECTS);
    $finish;
  end

endmodule

// ============================================================================
// tb_sorter.sv : sorter unit test at the build sizes and reduced shapes
// ============================================================================

module tb_sorter;
  import dbk_pkg::*;

  localparam int NUM_SHAPES = 16;
  localparam int WATCHDOG = 60000;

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
  // Shapes under test
  // ==========================================================================
  // Build shapes first, then one-batch and three-batch shapes of the reduced
  // builds, including fewer candidates than output slots, then the build
  // shapes and the 8x16 shapes at 8 and 12 objects.
  tb_sorter_shape #(
      .BATCH      (JET_BATCH),
      .NUM_BATCHES(CORE_GROUPS),
      .NUM_OUT    (NUM_OBJECTS),
      .SEED       (11)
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
      .BATCH      (EG_BATCH),
      .NUM_BATCHES(CORE_GROUPS),
      .NUM_OUT    (NUM_OBJECTS),
      .SEED       (12)
  ) u_eg (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[1]),
      .errors_o (errors[1]),
      .checked_o(checked[1])
  );

  tb_sorter_shape #(
      .BATCH      (8),
      .NUM_BATCHES(1),
      .NUM_OUT    (8),
      .SEED       (13)
  ) u_jet_4x32 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[2]),
      .errors_o (errors[2]),
      .checked_o(checked[2])
  );

  tb_sorter_shape #(
      .BATCH      (32),
      .NUM_BATCHES(1),
      .NUM_OUT    (16),
      .SEED       (14)
  ) u_eg_4x32 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[3]),
      .errors_o (errors[3]),
      .checked_o(checked[3])
  );

  tb_sorter_shape #(
      .BATCH      (2),
      .NUM_BATCHES(1),
      .NUM_OUT    (8),
      .SEED       (15)
  ) u_jet_4x8 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[4]),
      .errors_o (errors[4]),
      .checked_o(checked[4])
  );

  tb_sorter_shape #(
      .BATCH      (8),
      .NUM_BATCHES(1),
      .NUM_OUT    (12),
      .SEED       (16)
  ) u_eg_4x8 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[5]),
      .errors_o (errors[5]),
      .checked_o(checked[5])
  );

  tb_sorter_shape #(
      .BATCH      (4),
      .NUM_BATCHES(3),
      .NUM_OUT    (12),
      .SEED       (17)
  ) u_jet_12x16 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[6]),
      .errors_o (errors[6]),
      .checked_o(checked[6])
  );

  tb_sorter_shape #(
      .BATCH      (16),
      .NUM_BATCHES(3),
      .NUM_OUT    (9),
      .SEED       (18)
  ) u_eg_12x16 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[7]),
      .errors_o (errors[7]),
      .checked_o(checked[7])
  );

  tb_sorter_shape #(
      .BATCH      (1),
      .NUM_BATCHES(1),
      .NUM_OUT    (8),
      .SEED       (19)
  ) u_jet_4x4 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[8]),
      .errors_o (errors[8]),
      .checked_o(checked[8])
  );

  tb_sorter_shape #(
      .BATCH      (16),
      .NUM_BATCHES(2),
      .NUM_OUT    (16),
      .SEED       (20)
  ) u_eg_8x16 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[9]),
      .errors_o (errors[9]),
      .checked_o(checked[9])
  );

  tb_sorter_shape #(
      .BATCH      (8),
      .NUM_BATCHES(4),
      .NUM_OUT    (8),
      .SEED       (21)
  ) u_jet_n8 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[10]),
      .errors_o (errors[10]),
      .checked_o(checked[10])
  );

  tb_sorter_shape #(
      .BATCH      (32),
      .NUM_BATCHES(4),
      .NUM_OUT    (8),
      .SEED       (22)
  ) u_eg_n8 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[11]),
      .errors_o (errors[11]),
      .checked_o(checked[11])
  );

  tb_sorter_shape #(
      .BATCH      (8),
      .NUM_BATCHES(4),
      .NUM_OUT    (12),
      .SEED       (23)
  ) u_jet_n12 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[12]),
      .errors_o (errors[12]),
      .checked_o(checked[12])
  );

  tb_sorter_shape #(
      .BATCH      (32),
      .NUM_BATCHES(4),
      .NUM_OUT    (12),
      .SEED       (24)
  ) u_eg_n12 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[13]),
      .errors_o (errors[13]),
      .checked_o(checked[13])
  );

  tb_sorter_shape #(
      .BATCH      (4),
      .NUM_BATCHES(2),
      .NUM_OUT    (12),
      .SEED       (25)
  ) u_jet_8x16 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[14]),
      .errors_o (errors[14]),
      .checked_o(checked[14])
  );

  tb_sorter_shape #(
      .BATCH      (16),
      .NUM_BATCHES(2),
      .NUM_OUT    (12),
      .SEED       (26)
  ) u_eg_8x16_n12 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .started_i(started),
      .done_o   (done[15]),
      .errors_o (errors[15]),
      .checked_o(checked[15])
  );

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

    repeat (1003) @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (!(&done) && cycle < WATCHDOG) @(posedge clk);

    total_errors = 0;
    min_checked  = 1 << 30;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      total_errors += errors[s];
      if (checked[s] < min_checked) min_checked = checked[s];
      $display("shape %0d: %0d lists checked, %0d errors", s, checked[s], errors[s]);
    end

    if (!(&done)) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end else if (total_errors != 0 || min_checked == 0) begin
      $display("TEST FAILED: %0d errors, fewest lists checked %0d", total_errors, min_checked);
      $fatal(1);
    end
    $display("TEST PASSED: %0d shapes, at least %0d lists each", NUM_SHAPES, min_checked);
    $finish;
  end

endmodule

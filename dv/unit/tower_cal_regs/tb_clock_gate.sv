// ============================================================================
// tb_clock_gate.sv : registers on a gated clock against enable registers
// ============================================================================

// Registers on the clock of dbk_clock_gate must sample what registers on
// clk_i with the same enable sample at that edge, including data that
// changes on the same edge (the gated-clock race). The enable comes from a
// register on the rising edge, as in the design. Chains clk -> gated, gated
// -> gated and gated -> clk are compared with their enable-register twins.
// Plain Verilog, for Icarus (run_icarus.sh) and Verilator alike.

module tb_clock_gate;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic [15:0] count_q = '0;
  logic        en_q = 1'b0;
  logic        test_en_q = 1'b0;
  logic        gclk;

  dbk_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (en_q),
      .test_en_i(test_en_q),
      .clk_o    (gclk)
  );

  always @(posedge clk) begin
    count_q   <= count_q + 16'd1;
    en_q      <= ($urandom_range(0, 2) == 0);
    test_en_q <= ($urandom_range(0, 15) == 0);
  end

  // Gated registers and their twins on clk with a load enable
  logic [15:0] g1_q = '0, g2_q = '0, c3_q = '0;
  logic [15:0] r1_q = '0, r2_q = '0, r3_q = '0;

  always @(posedge gclk) begin
    g1_q <= count_q;
    g2_q <= g1_q ^ 16'h5a5a;
  end

  always @(posedge clk) begin
    c3_q <= g2_q;
    if (en_q || test_en_q) begin
      r1_q <= count_q;
      r2_q <= r1_q ^ 16'h5a5a;
    end
    r3_q <= r2_q;
  end

  int errors = 0;
  int loads = 0;
  int cycles = 20000;

  always @(negedge clk) begin
    if (g1_q !== r1_q || g2_q !== r2_q || c3_q !== r3_q) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t: gated %h %h %h, enable registers %h %h %h", $time, g1_q, g2_q, c3_q,
                 r1_q, r2_q, r3_q);
      end
    end
  end

  always @(posedge gclk) loads++;

  initial begin
    if ($value$plusargs("cycles=%d", cycles)) begin
    end
    repeat (cycles) @(negedge clk);
    $display("%0d cycles, %0d gated edges", cycles, loads);
    if (loads == 0 || loads == cycles) errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

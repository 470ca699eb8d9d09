// ============================================================================
// dbk_esums_csa.sv : carry-save adder tree, two outputs
// ============================================================================

module dbk_esums_csa #(
    parameter int OPERANDS = 8,
    parameter int WIDTH    = 16
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [OPERANDS-1:0][WIDTH-1:0] operands_i,
    output logic [   WIDTH-1:0]            sum_o,
    output logic [   WIDTH-1:0]            carry_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Tree shape
  // --------------------------------------------------------------------------
  function automatic int operands_after(input int levels);
    int count;
    count = OPERANDS;
    for (int l = 0; l < levels; l++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int tree_levels();
    int count;
    int levels;
    count  = OPERANDS;
    levels = 0;
    while (count > 2) begin
      count  = count - count / 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int LEVELS = tree_levels();

  // --------------------------------------------------------------------------
  // 3:2 compressor levels
  // --------------------------------------------------------------------------
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    // verilog_format: off
    localparam int IN     = operands_after(l);
    localparam int GROUPS = IN / 3;
    localparam int PASS   = IN - 3 * GROUPS;
    localparam int OUT    = 2 * GROUPS + PASS;
    // verilog_format: on

    // Slots past the operand count of a level are tied to zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [OPERANDS-1:0][WIDTH-1:0] in_ops;
    logic [OPERANDS-1:0][WIDTH-1:0] out_ops;
    /* verilator lint_on UNUSEDSIGNAL */

    if (l == 0) begin : g_first
      assign in_ops = operands_i;
    end else begin : g_next
      assign in_ops = g_level[l-1].out_ops;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_compress
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;
      logic [WIDTH-2:0] majority;

      assign a = in_ops[3*g];
      assign b = in_ops[3*g+1];
      assign c = in_ops[3*g+2];
      assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
                        (b[WIDTH-2:0] & c[WIDTH-2:0]);

      assign out_ops[2*g] = a ^ b ^ c;
      assign out_ops[2*g+1] = {majority, 1'b0};
    end

    for (genvar p = 0; p < PASS; p++) begin : g_pass
      assign out_ops[2*GROUPS+p] = in_ops[3*GROUPS+p];
    end

    for (genvar u = OUT; u < OPERANDS; u++) begin : g_tie
      assign out_ops[u] = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  if (OPERANDS == 1) begin : g_single
    assign sum_o   = operands_i[0];
    assign carry_o = '0;
  end else if (LEVELS == 0) begin : g_direct
    assign sum_o   = operands_i[0];
    assign carry_o = operands_i[1];
  end else begin : g_tree
    assign sum_o   = g_level[LEVELS-1].out_ops[0];
    assign carry_o = g_level[LEVELS-1].out_ops[1];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // The tree is combinational, and the clock and reset serve only the checks.
`ifndef SYNTHESIS
  logic [WIDTH-1:0] operand_total;

  always_comb begin
    operand_total = '0;
    for (int i = 0; i < OPERANDS; i++) begin
      operand_total += operands_i[i];
    end
  end
`endif

  `DBK_ASSERT(sum_preserved_a, WIDTH'(sum_o + carry_o) == operand_total, clk_i, rst_ni)

endmodule

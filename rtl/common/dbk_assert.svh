// ============================================================================
// dbk_assert.svh : assertion macros
// ============================================================================

`ifndef DBK_ASSERT_SVH
`define DBK_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion, disabled while the given active-low reset is asserted
`define DBK_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal has no X or Z outside reset
`define DBK_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `DBK_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Cover point
`define DBK_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define DBK_ASSERT(name, prop, clk, rst_n)
`define DBK_ASSERT_KNOWN(name, sig, clk, rst_n)
`define DBK_COVER(name, prop, clk, rst_n)

`endif

`endif

// =============================================================================
// bgw_assert.svh
// Concurrent assertion macros shared by every module
// =============================================================================

`ifndef BGW_ASSERT_SVH
`define BGW_ASSERT_SVH

// Assertions are compiled for simulation only; synthesis defines SYNTHESIS
`ifndef SYNTHESIS
`define BGW_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define BGW_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define BGW_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define BGW_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `BGW_ASSERT(name, !$isunknown(sig), clk, rst_n)
`else
`define BGW_ASSERT(name, prop, clk, rst_n)
`define BGW_ASSUME(name, prop, clk, rst_n)
`define BGW_COVER(name, prop, clk, rst_n)
`define BGW_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif

`endif

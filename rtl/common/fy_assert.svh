// Assertion macros, compiled out for synthesis.
`ifndef FY_ASSERT_SVH
`define FY_ASSERT_SVH

`ifndef SYNTHESIS
`define FY_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

`define FY_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `FY_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define FY_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define FY_ASSERT(name, prop, clk, rst_n)
`define FY_ASSERT_KNOWN(name, sig, clk, rst_n)
`define FY_COVER(name, prop, clk, rst_n)
`endif

`endif

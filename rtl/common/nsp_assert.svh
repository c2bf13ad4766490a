// Assertion macros

`ifndef NSP_ASSERT_SVH
`define NSP_ASSERT_SVH

// Synthesis and formal front ends see none of the concurrent properties below.
`ifdef SYNTHESIS

`define NSP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define NSP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define NSP_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`else

// Every property is also disabled at time zero. A simulator that starts from random state can see a
// clock edge there before the testbench has applied reset.
`define NSP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (prop)) \
    else $error("assertion %m failed");

`define NSP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) !$isunknown(sig)) \
    else $error("assertion %m failed");

`define NSP_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (prop));

`endif

`endif

// Assertion macros shared by every unit.
`ifndef TIC_ASSERT_SVH
`define TIC_ASSERT_SVH

`ifndef SYNTHESIS
`define TIC_ASSERT(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");
`define TIC_ASSERT_INIT(name, expr) \
  initial name : assert (expr) else $fatal(1, "%m: %s", `"name`");
`define TIC_COVER(name, clk, rst_n, prop) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define TIC_ASSERT(name, clk, rst_n, prop)
`define TIC_ASSERT_INIT(name, expr)
`define TIC_COVER(name, clk, rst_n, prop)
`endif

`endif

`ifndef ERY_ASSERT_SVH
`define ERY_ASSERT_SVH

// concurrent checks, left out of synthesis and Icarus, which cannot parse them
`ifndef ERY_NO_SVA
`ifdef SYNTHESIS
`define ERY_NO_SVA
`elsif __ICARUS__
`define ERY_NO_SVA
`endif
`endif

`ifndef ERY_NO_SVA
`define ERY_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

`define ERY_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `ERY_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define ERY_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define ERY_ASSERT_INIT(name, expr) \
  initial begin : name \
    if (!(expr)) $error("%m: %s failed", `"name`"); \
  end
`else
`define ERY_ASSERT(name, prop, clk, rst_n)
`define ERY_ASSERT_KNOWN(name, sig, clk, rst_n)
`define ERY_COVER(name, prop, clk, rst_n)
`define ERY_ASSERT_INIT(name, expr)
`endif

`endif

`ifndef HG_ASSERT_SVH
`define HG_ASSERT_SVH

// concurrent properties for simulation; synthesis sees nothing
`ifndef SYNTHESIS
`define HG_ASSERT(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");
`define HG_ASSUME(name, clk, rst_n, prop) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define HG_COVER(name, clk, rst_n, prop) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define HG_ASSERT(name, clk, rst_n, prop)
`define HG_ASSUME(name, clk, rst_n, prop)
`define HG_COVER(name, clk, rst_n, prop)
`endif

// one-expression invariants, the form that sby accepts, also checked in simulation
`ifdef FORMAL
`define HG_INVARIANT(name, clk, rst_n, expr) \
  always_ff @(posedge clk) if (rst_n) name : assert (expr);
`elsif SYNTHESIS
`define HG_INVARIANT(name, clk, rst_n, expr)
`else
`define HG_INVARIANT(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
    else $error("%m: %s failed", `"name`");
`endif

`endif

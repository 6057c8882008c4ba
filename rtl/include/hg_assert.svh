`ifndef HG_ASSERT_SVH
`define HG_ASSERT_SVH

// concurrent properties for simulation, clocked immediate ones for the
// proofs, nothing for synthesis. yosys-slang takes neither implications nor
// $stable, so a property with an implication uses HG_ASSERT_IMPLIES (|->) or
// HG_ASSERT_NEXT (|=>) and writes $stable(x) as x == $past(x). The covers of
// the proofs are in their harnesses.
`ifdef FORMAL
`define HG_ASSERT(name, clk, rst_n, prop) \
  always_ff @(posedge clk) if (rst_n) name : assert (prop);
`define HG_ASSERT_IMPLIES(name, clk, rst_n, antecedent, consequent) \
  always_ff @(posedge clk) if ((rst_n) && (antecedent)) name : assert (consequent);
`define HG_ASSERT_NEXT(name, clk, rst_n, antecedent, consequent) \
  always_ff @(posedge clk) \
    if ((rst_n) && $past(rst_n) && $past(antecedent)) name : assert (consequent);
`define HG_ASSUME(name, clk, rst_n, prop) \
  always_ff @(posedge clk) if (rst_n) name : assume (prop);
`define HG_COVER(name, clk, rst_n, prop)
`elsif SYNTHESIS
`define HG_ASSERT(name, clk, rst_n, prop)
`define HG_ASSERT_IMPLIES(name, clk, rst_n, antecedent, consequent)
`define HG_ASSERT_NEXT(name, clk, rst_n, antecedent, consequent)
`define HG_ASSUME(name, clk, rst_n, prop)
`define HG_COVER(name, clk, rst_n, prop)
`else
`define HG_ASSERT(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");
`define HG_ASSERT_IMPLIES(name, clk, rst_n, antecedent, consequent) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (antecedent) |-> (consequent)) \
    else $error("%m: %s failed", `"name`");
`define HG_ASSERT_NEXT(name, clk, rst_n, antecedent, consequent) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (antecedent) |=> (consequent)) \
    else $error("%m: %s failed", `"name`");
`define HG_ASSUME(name, clk, rst_n, prop) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define HG_COVER(name, clk, rst_n, prop) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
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

// Formal property macros

`ifndef ELW_FORMAL_SVH
`define ELW_FORMAL_SVH

// A property is one expression over inputs and registered state, so that
// read_slang takes it for SymbiYosys and Verilator checks it in every
// simulation. A rule is a property of a unit's input. A proof that leaves the
// driving unit out assumes it, and a simulation checks it on the driver.
`ifdef ELW_FORMAL

`define ELW_PROPERTY(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (expr));

`define ELW_RULE(name, clk, rst_n, expr) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (expr));

// The variants ending in _NOW check the state of the same cycle, so that an induction step of
// one cycle can use them. An invariant strengthens such a proof. A search for a planted fault
// leaves the invariants out, so that its trace ends on the property that the fault breaks.
`define ELW_PROPERTY_NOW(name, clk, rst_n, expr) \
  always_comb if (rst_n) name : assert (expr);

`define ELW_RULE_NOW(name, clk, rst_n, expr) \
  always_comb if (rst_n) name : assume (expr);

`ifdef ELW_FAULT_SEARCH
`define ELW_INVARIANT(name, clk, rst_n, expr)
`else
`define ELW_INVARIANT(name, clk, rst_n, expr) `ELW_PROPERTY_NOW(name, clk, rst_n, expr)
`endif

`else

`define ELW_PROPERTY(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
    else $error("%m: property %s failed", `"name`");

`define ELW_RULE(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
    else $error("%m: interface rule %s failed", `"name`");

`define ELW_PROPERTY_NOW(name, clk, rst_n, expr) `ELW_PROPERTY(name, clk, rst_n, expr)

`define ELW_RULE_NOW(name, clk, rst_n, expr) `ELW_RULE(name, clk, rst_n, expr)

`define ELW_INVARIANT(name, clk, rst_n, expr) `ELW_PROPERTY(name, clk, rst_n, expr)

`endif

`endif

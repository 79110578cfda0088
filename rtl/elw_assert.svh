// Assertion macros

`ifndef ELW_ASSERT_SVH
`define ELW_ASSERT_SVH

// Concurrent assertions are compiled for simulation and formal runs and left
// out of synthesis. ELW_ASSERT_F takes a single boolean expression so that the
// same check runs in Verilator and in SymbiYosys through read_slang.
`ifndef SYNTHESIS

`define ELW_ASSERT(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define ELW_ASSERT_F(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (expr));

`define ELW_ASSUME(name, clk, rst_n, prop) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define ELW_COVER(name, clk, rst_n, prop) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Hold payload while valid waits for ready
`define ELW_ASSERT_STREAM(name, clk, rst_n, valid, ready, payload) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: stream %s dropped or changed a held beat", `"name`");

`define ELW_ASSERT_KNOWN(name, clk, rst_n, sig) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

`else

`define ELW_ASSERT(name, clk, rst_n, prop)
`define ELW_ASSERT_F(name, clk, rst_n, expr)
`define ELW_ASSUME(name, clk, rst_n, prop)
`define ELW_COVER(name, clk, rst_n, prop)
`define ELW_ASSERT_STREAM(name, clk, rst_n, valid, ready, payload)
`define ELW_ASSERT_KNOWN(name, clk, rst_n, sig)

`endif

`endif

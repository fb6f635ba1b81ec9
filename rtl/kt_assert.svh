// Assertion macros of the RTL

`ifndef KT_ASSERT_SVH
`define KT_ASSERT_SVH

// Every macro takes a label, the expression or property to check, and optionally the clock and
// the active-low reset (clk_i and rst_ni by default). A check is off while its reset is low, and
// a block without a reset passes 1'b1. For synthesis the macros expand to nothing.
`ifndef SYNTHESIS

// Each check reads its reset through a net of its own. Verilator reports an asynchronous reset
// that a multi-cycle property samples directly as a signal that is also used synchronously.
`define KT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  logic name``_in_reset; \
  assign name``_in_reset = !(rst_n); \
  name : assert property (@(posedge clk) disable iff (name``_in_reset) (prop));

// The expression is negated rather than put under "not", so an unknown value fails too.
`define KT_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni) \
  `KT_ASSERT(name, !(expr), clk, rst_n)

`define KT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `KT_ASSERT(name, !$isunknown(sig), clk, rst_n)

// A constraint on inputs for formal proofs, which simulation checks like an assertion
`define KT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  logic name``_in_reset; \
  assign name``_in_reset = !(rst_n); \
  name : assume property (@(posedge clk) disable iff (name``_in_reset) (prop));

`else

`define KT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define KT_ASSERT_NEVER(name, expr, clk = clk_i, rst_n = rst_ni)
`define KT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define KT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif

// Assertion macros of the signal processor, removed when SYNTHESIS is defined.
`ifndef SGR_ASSERT_SVH
`define SGR_ASSERT_SVH

// Each macro carries its own semicolon, so a use is written without one.

`ifndef SYNTHESIS

// Property on clk_i, off while rst_ni is low
`define SGR_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// No X or Z on a signal while out of reset
`define SGR_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig));

// Property on an explicit clock and active-low reset
`define SGR_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Cover point on clk_i, off while rst_ni is low
`define SGR_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Elaboration check on parameters
`define SGR_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end

`else

`define SGR_ASSERT(name, prop)
`define SGR_ASSERT_KNOWN(name, sig)
`define SGR_ASSERT_CLK(name, prop, clk, rst_n)
`define SGR_COVER(name, prop)
`define SGR_ASSERT_INIT(name, cond)

`endif

`endif

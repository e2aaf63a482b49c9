// Assertion macros shared by every module

`ifndef MK_ASSERT_SVH
`define MK_ASSERT_SVH

// Synthesis never sees the properties, and a simulation can drop them with
// MK_NO_ASSERT when it runs a netlist against the same testbench.
`ifndef SYNTHESIS
`ifndef MK_NO_ASSERT
`define MK_ASSERT_ON
`endif
`endif

`ifdef MK_ASSERT_ON

// Lint takes the reset term of disable iff for a synchronous use of the
// asynchronous reset, so the lint run (MK_LINT) leaves it out and keeps that
// warning for every real use in the logic.
`ifdef MK_LINT
`define MK_DISABLE(rst_n) 1'b0
`else
`define MK_DISABLE(rst_n) !(rst_n)
`endif

`define MK_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (`MK_DISABLE(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define MK_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (`MK_DISABLE(rst_n)) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define MK_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (`MK_DISABLE(rst_n)) (prop));

`define MK_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `MK_ASSERT(name, !$isunknown(sig), clk, rst_n)

// A property that must hold while the reset is asserted
`ifdef MK_LINT
`define MK_ASSERT_IN_RESET(name, prop, clk, rst_n)
`else
`define MK_ASSERT_IN_RESET(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) !(rst_n) |-> (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`endif

// Valid must hold with stable payload until ready
`define MK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name``_hold: assert property (@(posedge clk) disable iff (`MK_DISABLE(rst_n)) \
    (valid) && !(ready) |=> (valid) && $stable(payload)) \
    else $error("%m: handshake %s dropped or changed", `"name`");

`define MK_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $error("%m: parameter check %s failed", `"name`"); \
  end

`else

`define MK_ASSERT(name, prop, clk, rst_n)
`define MK_ASSUME(name, prop, clk, rst_n)
`define MK_COVER(name, prop, clk, rst_n)
`define MK_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MK_ASSERT_IN_RESET(name, prop, clk, rst_n)
`define MK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define MK_ASSERT_INIT(name, prop)

`endif

`endif

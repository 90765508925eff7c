`ifndef JV_ASSERT_SVH
`define JV_ASSERT_SVH

// every macro samples on clk_i and is disabled while rst_ni is low
`ifndef SYNTHESIS

// disable iff reads the asynchronous reset as a sampled signal on purpose, so
// the lint rule against mixed reset use is waived for the assertion alone.
// time zero is excluded because a simulation that starts from random state
// may see a clock edge before the testbench has driven reset
`define JV_ASSERT_CLK(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (prop)) \
  else $error("assertion %m failed"); \
  /* verilator lint_on SYNCASYNCNET */

`define JV_ASSERT(name, prop) `JV_ASSERT_CLK(name, prop, clk_i, rst_ni)

`define JV_ASSERT_NEVER(name, cond) `JV_ASSERT(name, !(cond))

`define JV_ASSERT_KNOWN(name, sig) `JV_ASSERT(name, !$isunknown(sig))

// valid held and payload stable while ready is low
`define JV_ASSERT_HS(name, valid, ready, payload) \
  `JV_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload))

// combinational check for modules without a clock, taken once the inputs have settled
// and, like the clocked checks, not at time zero
`define JV_ASSERT_COMB(name, cond) \
  always_comb begin \
    name : assert final ($time == 0 || $isunknown(cond) || (cond)) \
    else $error("assertion %m failed"); \
  end

`define JV_COVER(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

`else

`define JV_ASSERT_CLK(name, prop, clk, rst_n)
`define JV_ASSERT(name, prop)
`define JV_ASSERT_NEVER(name, cond)
`define JV_ASSERT_KNOWN(name, sig)
`define JV_ASSERT_HS(name, valid, ready, payload)
`define JV_ASSERT_COMB(name, cond)
`define JV_COVER(name, prop)

`endif

`endif

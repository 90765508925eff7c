`ifndef JV_FV_SVH
`define JV_FV_SVH

// harness properties on clk_i, disabled while rst_ni is low
`ifdef FORMAL

`define JV_FV_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define JV_FV_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define JV_FV_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

// simulation checks the assumptions as assertions, from the first edge after time zero
`define JV_FV_ASSUME(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

`define JV_FV_ASSERT(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (prop)) \
  else $error("assertion %m failed"); \
  /* verilator lint_on SYNCASYNCNET */

`define JV_FV_COVER(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

`endif

`endif

// the proof reads the design with its own checks off and these as single-expression assertions
// the file has no include guard because every checker includes it and undefines JV_CHECK
// at its end, to keep the macro out of the files read after it in the same unit
`ifdef FORMAL
`define JV_CHECK(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JV_CHECK(name, prop) `JV_ASSERT(name, prop)
`endif

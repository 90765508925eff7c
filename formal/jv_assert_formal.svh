`ifndef JV_ASSERT_SVH
`define JV_ASSERT_SVH

// read ahead of the rtl in one compilation unit, so the include guard keeps
// jv_assert.svh out; yosys has no $time and takes one expression per assertion,
// so the handshake check keeps its previous cycle in helper registers

`define JV_ASSERT_CLK(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define JV_ASSERT(name, prop) `JV_ASSERT_CLK(name, prop, clk_i, rst_ni)

`define JV_ASSERT_NEVER(name, cond) `JV_ASSERT(name, !(cond))

`define JV_ASSERT_KNOWN(name, sig)

`define JV_ASSERT_HS(name, valid, ready, payload) \
  logic name``_held_q; \
  logic [$bits(payload)-1:0] name``_payload_q; \
  always_ff @(posedge clk_i) begin \
    name``_held_q <= rst_ni && (valid) && !(ready); \
    name``_payload_q <= payload; \
  end \
  `JV_ASSERT(name, !name``_held_q || ((valid) && (payload) == name``_payload_q))

`define JV_ASSERT_COMB(name, cond)

`define JV_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`endif

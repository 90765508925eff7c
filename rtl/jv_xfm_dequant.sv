`include "jv_assert.svh"

module jv_xfm_dequant
  import jv_pkg::*;
#(
    parameter int unsigned META_W = 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          entry_valid_i,
    input  logic [       7:0][   Q_W-1:0] entry_i,
    input  logic                          valid_i,
    input  logic [META_W-1:0]             meta_i,
    input  logic [       7:0][COEF_W-1:0] q_i,
    output logic                          valid_o,
    output logic [META_W-1:0]             meta_o,
    output logic [       7:0][ DEQ_W-1:0] coef_o
);

  localparam int unsigned PROD_W = COEF_W + Q_W + 1;
  localparam int unsigned TOP_W = PROD_W - DEQ_W + 1;

  // quantization entries
  // the read data is registered on arrival, a cycle before its column, to keep the
  // input port out of the multiplier path
  logic [7:0][Q_W-1:0] entry_q;

  always_ff @(posedge clk_i) begin
    if (entry_valid_i) begin
      entry_q <= entry_i;
    end
  end

  // products
  logic signed [PROD_W-1:0] product[8];

  always_comb begin
    for (int v = 0; v < 8; v++) begin
      product[v] = PROD_W'(signed'(q_i[v])) * PROD_W'(signed'({1'b0, entry_q[v]}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      meta_o <= meta_i;
      for (int v = 0; v < 8; v++) begin
        coef_o[v] <= DEQ_W'(product[v]);
      end
    end
  end

  // checks
  `JV_ASSERT(entry_ahead_a, valid_i |-> $past(entry_valid_i))

  for (genvar v = 0; v < 8; v++) begin : g_check
    `JV_ASSERT(entry_nonzero_a, valid_i |-> entry_q[v] != '0)
    `JV_ASSERT(product_fits_a,
               valid_i |-> product[v][PROD_W-1-:TOP_W] == {TOP_W{product[v][DEQ_W-1]}})
  end

endmodule

`include "jv_assert.svh"

module jv_xfm_quant
  import jv_pkg::*;
#(
    parameter int unsigned META_W = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic [META_W-1:0]              meta_i,
    input  logic [       7:0][DCT_F_W-1:0] coef_i,
    input  logic [       7:0][  RCP_W-1:0] rcp_i,
    output logic                           valid_o,
    output logic [META_W-1:0]              meta_o,
    output logic [       7:0][ COEF_W-1:0] q_o
);

  localparam int unsigned MAG_W = DCT_F_W - 1;
  localparam int unsigned LOW_W = 11;
  localparam int unsigned HIGH_W = RCP_W - LOW_W;
  localparam int unsigned LOW_PROD_W = MAG_W + LOW_W + 1;
  localparam int unsigned HIGH_PROD_W = MAG_W + HIGH_W + 2;
  localparam int unsigned ACC_W = HIGH_PROD_W + LOW_W + 1;
  localparam int unsigned QUOT_W = ACC_W - QUANT_SHIFT;
  localparam int unsigned TOP_W = QUOT_W - COEF_W + 1;
  localparam logic [HIGH_PROD_W-1:0] ROUND_HIGH = HIGH_PROD_W'(1) << (QUANT_SHIFT - 1 - LOW_W);
  localparam logic [RCP_W-1:0] RCP_MAX = RCP_W'(1) << RCP_SHIFT;

  // multiply in two halves of the reciprocal
  // A negative F enters as its ones' complement with one more RCP added,
  // which gives |F| x RCP without a negation ahead of the multiplier. Its
  // rounding constant is -2^27, so inverting the shifted sum yields
  // -((|F| x RCP + 2^27) >> 28) and no negation is needed after it either.
  logic [7:0] sign;
  logic [7:0][MAG_W-1:0] magnitude;
  logic [7:0][LOW_W-1:0] rcp_low;
  logic [7:0][HIGH_W-1:0] rcp_high;
  logic [7:0][LOW_PROD_W-1:0] low_d;
  logic [7:0][HIGH_PROD_W-1:0] high_d;

  always_comb begin
    for (int v = 0; v < 8; v++) begin
      sign[v] = coef_i[v][DCT_F_W-1];
      magnitude[v] = coef_i[v][MAG_W-1:0] ^ {MAG_W{sign[v]}};
      {rcp_high[v], rcp_low[v]} = rcp_i[v];
      low_d[v] = LOW_PROD_W'(magnitude[v]) * LOW_PROD_W'(rcp_low[v])
          + (sign[v] ? LOW_PROD_W'(rcp_low[v]) : '0);
      high_d[v] = HIGH_PROD_W'(magnitude[v]) * HIGH_PROD_W'(rcp_high[v])
          + (sign[v] ? HIGH_PROD_W'(rcp_high[v]) - ROUND_HIGH : ROUND_HIGH);
    end
  end

  logic valid_q;
  logic [META_W-1:0] meta_q;
  logic [7:0] sign_q;
  logic [7:0][LOW_PROD_W-1:0] low_q;
  logic [7:0][HIGH_PROD_W-1:0] high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= valid_i;
      valid_o <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      meta_q <= meta_i;
      sign_q <= sign;
      low_q  <= low_d;
      high_q <= high_d;
    end
  end

  // combine and round
  logic [7:0][ ACC_W-1:0] acc;
  logic [7:0][QUOT_W-1:0] quotient;

  always_comb begin
    for (int v = 0; v < 8; v++) begin
      acc[v] = (ACC_W'(signed'(high_q[v])) <<< LOW_W) + ACC_W'(low_q[v]);
      quotient[v] = acc[v][ACC_W-1:QUANT_SHIFT] ^ {QUOT_W{sign_q[v]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      meta_o <= meta_q;
      for (int v = 0; v < 8; v++) begin
        q_o[v] <= COEF_W'(quotient[v]);
      end
    end
  end

  // checks
  for (genvar v = 0; v < 8; v++) begin : g_check
    `JV_ASSERT(rcp_range_a, valid_i |-> rcp_i[v] != '0 && rcp_i[v] <= RCP_MAX)
    `JV_ASSERT(quotient_fits_a,
               valid_q |-> quotient[v][QUOT_W-1-:TOP_W] == {TOP_W{quotient[v][COEF_W-1]}})
  end

endmodule

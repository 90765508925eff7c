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
  localparam int unsigned LOW_PROD_W = MAG_W + LOW_W;
  localparam int unsigned HIGH_PROD_W = MAG_W + HIGH_W;
  localparam int unsigned ACC_W = MAG_W + RCP_W + 2;
  localparam int unsigned QUOT_W = ACC_W - QUANT_SHIFT;
  localparam int unsigned TOP_W = QUOT_W - COEF_W + 1;
  localparam logic [ACC_W-1:0] ROUND = ACC_W'(1) << (QUANT_SHIFT - 1);
  localparam logic [ACC_W-1:0] ROUND_NEGATIVE = -ROUND;
  localparam logic [RCP_W-1:0] RCP_MAX = RCP_W'(1) << RCP_SHIFT;

  // products of the two reciprocal halves
  // a negative F enters as its ones' complement, and stage 2 adds the missing RCP and
  // rounds with -2^27, which avoids a negation before and after the multipliers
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
      low_d[v] = LOW_PROD_W'(magnitude[v]) * LOW_PROD_W'(rcp_low[v]);
      high_d[v] = HIGH_PROD_W'(magnitude[v]) * HIGH_PROD_W'(rcp_high[v]);
    end
  end

  logic valid_q;
  logic [META_W-1:0] meta_q;
  logic [7:0] sign_q;
  logic [7:0][RCP_W-1:0] rcp_q;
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
      rcp_q  <= rcp_i;
      low_q  <= low_d;
      high_q <= high_d;
    end
  end

  // carry-save add and rounding
  logic [7:0][ ACC_W-1:0] high_term;
  logic [7:0][ ACC_W-1:0] low_term;
  logic [7:0][ ACC_W-1:0] round_term;
  logic [7:0][ ACC_W-1:0] partial_sum;
  logic [7:0][ ACC_W-1:0] partial_carry;
  logic [7:0][ ACC_W-1:0] acc;
  logic [7:0][QUOT_W-1:0] quotient;

  always_comb begin
    for (int v = 0; v < 8; v++) begin
      high_term[v] = ACC_W'(high_q[v]) << LOW_W;
      low_term[v] = ACC_W'(low_q[v]);
      // an or in place of an add, because RCP stays below the rounding bit
      round_term[v] = sign_q[v] ? ROUND_NEGATIVE | ACC_W'(rcp_q[v]) : ROUND;
      partial_sum[v] = high_term[v] ^ low_term[v] ^ round_term[v];
      partial_carry[v] = ((high_term[v] & low_term[v]) | (high_term[v] & round_term[v])
          | (low_term[v] & round_term[v])) << 1;
      acc[v] = partial_sum[v] + partial_carry[v];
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
  if (RCP_W >= QUANT_SHIFT - 1) begin : g_width_error
    $error("jv_xfm_quant: RCP_W reaches the rounding bit");
  end

  for (genvar v = 0; v < 8; v++) begin : g_check
    `JV_ASSERT(rcp_range_a, valid_i |-> rcp_i[v] != '0 && rcp_i[v] <= RCP_MAX)
    `JV_ASSERT(quotient_fits_a,
               valid_q |-> quotient[v][QUOT_W-1-:TOP_W] == {TOP_W{quotient[v][COEF_W-1]}})
  end

endmodule

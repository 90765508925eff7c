`include "jv_assert.svh"

module jv_xfm_idct
  import jv_pkg::*, jv_xfm_pkg::*;
#(
    parameter int unsigned IN_W   = DEQ_W,
    parameter int unsigned OUT_W  = INV_H_W,
    parameter int unsigned SHIFT  = INV_FIRST_SHIFT,
    parameter int unsigned META_W = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  logic [META_W-1:0]            meta_i,
    input  logic [       7:0][ IN_W-1:0] data_i,
    output logic                         valid_o,
    output logic [META_W-1:0]            meta_o,
    output logic [       7:0][OUT_W-1:0] data_o
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned PAIR_W = IN_W + 1;

  // the sum over u of |K(u, x)| is below 8 x 2^17 for every x
  localparam int unsigned SUM_W = IN_W + DCT_K_FRAC + 3;
  localparam int unsigned RES_W = SUM_W - SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) << (SHIFT - 1);

  logic [STAGES-1:0] valid_q;
  logic [META_W-1:0] meta_q  [STAGES];

  // valid and meta alongside the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= meta_i;
    for (int stage = 1; stage < STAGES; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  assign valid_o = valid_q[STAGES-1];
  assign meta_o  = meta_q[STAGES-1];

  // products
  // K(0, x) and K(4, x) are +-2^17, so coefficients 0 and 4 need only a sum and a shift
  logic signed [  IN_W-1:0] coef       [8];
  logic signed [PAIR_W-1:0] pair_q     [2];
  logic signed [ SUM_W-1:0] even_prod_q[2] [2];
  logic signed [ SUM_W-1:0] odd_prod_q [4] [4];

  function automatic logic signed [SUM_W-1:0] weigh(logic signed [IN_W-1:0] value,
                                                    logic signed [DCT_K_W-1:0] weight);
    return SUM_W'(value) * SUM_W'(weight);
  endfunction

  always_comb begin
    for (int u = 0; u < 8; u++) begin
      coef[u] = signed'(data_i[u]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      pair_q[0] <= PAIR_W'(coef[0]) + PAIR_W'(coef[4]);
      pair_q[1] <= PAIR_W'(coef[0]) - PAIR_W'(coef[4]);
      for (int x = 0; x < 2; x++) begin
        even_prod_q[x][0] <= weigh(coef[2], DCT_K_HALF[2][x]);
        even_prod_q[x][1] <= weigh(coef[6], DCT_K_HALF[6][x]);
      end
      for (int x = 0; x < 4; x++) begin
        for (int i = 0; i < 4; i++) begin
          odd_prod_q[x][i] <= weigh(coef[2*i+1], DCT_K_HALF[2*i+1][x]);
        end
      end
    end
  end

  // pair sums
  // the rounding constant rides in the even base, which reaches every output exactly once
  logic signed [SUM_W-1:0] base_q    [2];
  logic signed [SUM_W-1:0] rotation_q[2];
  logic signed [SUM_W-1:0] odd_pair_q[4] [2];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int x = 0; x < 2; x++) begin
        base_q[x] <= (SUM_W'(pair_q[x]) <<< DCT_K_FRAC) + ROUND;
        rotation_q[x] <= even_prod_q[x][0] + even_prod_q[x][1];
      end
      for (int x = 0; x < 4; x++) begin
        odd_pair_q[x][0] <= odd_prod_q[x][0] + odd_prod_q[x][1];
        odd_pair_q[x][1] <= odd_prod_q[x][2] + odd_prod_q[x][3];
      end
    end
  end

  // even and odd halves
  // K(2, x) and K(6, x) for x = 2 and 3 are those of x = 1 and 0 negated
  logic signed [SUM_W-1:0] even_q[4];
  logic signed [SUM_W-1:0] odd_q [4];

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      even_q[0] <= base_q[0] + rotation_q[0];
      even_q[1] <= base_q[1] + rotation_q[1];
      even_q[2] <= base_q[1] - rotation_q[1];
      even_q[3] <= base_q[0] - rotation_q[0];
      for (int x = 0; x < 4; x++) begin
        odd_q[x] <= odd_pair_q[x][0] + odd_pair_q[x][1];
      end
    end
  end

  // output butterfly and shift
  logic signed [  SUM_W:0] total [8];
  logic signed [RES_W-1:0] result[8];

  always_comb begin
    for (int x = 0; x < 4; x++) begin
      total[x]   = (SUM_W + 1)'(even_q[x]) + (SUM_W + 1)'(odd_q[x]);
      total[7-x] = (SUM_W + 1)'(even_q[x]) - (SUM_W + 1)'(odd_q[x]);
    end
    for (int x = 0; x < 8; x++) begin
      result[x] = total[x][SUM_W-1:SHIFT];
      data_o[x] = OUT_W'(result[x]);
    end
  end

  // checks
  if (RES_W > OUT_W) begin : g_width_error
    $error("jv_xfm_idct: result does not fit OUT_W");
  end

  for (genvar x = 0; x < 8; x++) begin : g_check
    `JV_ASSERT(total_fits_a, valid_o |-> total[x][SUM_W] == total[x][SUM_W-1])
  end

endmodule

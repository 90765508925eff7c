`include "jv_assert.svh"

module jv_xfm_row
  import jv_pkg::*, jv_xfm_pkg::*;
#(
    parameter int unsigned IN_W   = RESID_W,
    parameter int unsigned OUT_W  = DCT_R_W,
    parameter int unsigned SHIFT  = 9,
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

  localparam int unsigned STAGES = 4;
  localparam int unsigned BUT_W = IN_W + 1;
  localparam int unsigned EVEN_W = IN_W + 2;
  localparam int unsigned DC_W = IN_W + 3;

  // the sum over x of |K(u, x)| is at most 8 x 2^17 for every u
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

  // butterfly
  logic signed [ IN_W-1:0] sample[8];
  logic signed [BUT_W-1:0] even_q[4];
  logic signed [BUT_W-1:0] odd_q [4];

  always_comb begin
    for (int x = 0; x < 8; x++) begin
      sample[x] = signed'(data_i[x]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int x = 0; x < 4; x++) begin
        even_q[x] <= BUT_W'(sample[x]) + BUT_W'(sample[7-x]);
        odd_q[x]  <= BUT_W'(sample[x]) - BUT_W'(sample[7-x]);
      end
    end
  end

  // even half butterfly
  logic signed [EVEN_W-1:0] even_sum_q [2];
  logic signed [EVEN_W-1:0] even_diff_q[2];
  logic signed [ BUT_W-1:0] odd_delay_q[4];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int x = 0; x < 2; x++) begin
        even_sum_q[x]  <= EVEN_W'(even_q[x]) + EVEN_W'(even_q[3-x]);
        even_diff_q[x] <= EVEN_W'(even_q[x]) - EVEN_W'(even_q[3-x]);
      end
      odd_delay_q <= odd_q;
    end
  end

  // products
  // the rounding constant rides in the x = 0 product to spare the later stages a third addend
  logic signed [ DC_W-1:0] dc_q;
  logic signed [ DC_W-1:0] middle_q;
  logic signed [SUM_W-1:0] even_prod_q[2][2];
  logic signed [SUM_W-1:0] odd_prod_q [4][4];

  function automatic logic signed [SUM_W-1:0] weigh(logic signed [EVEN_W-1:0] value,
                                                    logic signed [DCT_K_W-1:0] weight);
    return SUM_W'(value) * SUM_W'(weight);
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      dc_q     <= DC_W'(even_sum_q[0]) + DC_W'(even_sum_q[1]);
      middle_q <= DC_W'(even_sum_q[0]) - DC_W'(even_sum_q[1]);
      for (int i = 0; i < 2; i++) begin
        even_prod_q[i][0] <= weigh(even_diff_q[0], DCT_K_HALF[4*i+2][0]) + ROUND;
        even_prod_q[i][1] <= weigh(even_diff_q[1], DCT_K_HALF[4*i+2][1]);
      end
      for (int i = 0; i < 4; i++) begin
        odd_prod_q[i][0] <= weigh(EVEN_W'(odd_delay_q[0]), DCT_K_HALF[2*i+1][0]) + ROUND;
        for (int x = 1; x < 4; x++) begin
          odd_prod_q[i][x] <= weigh(EVEN_W'(odd_delay_q[x]), DCT_K_HALF[2*i+1][x]);
        end
      end
    end
  end

  // first additions
  // K(0, x) and K(4, x) are +-2^17, so u = 0 and u = 4 need only a shift.
  logic signed [SUM_W-1:0] even_total_q[4];
  logic signed [SUM_W-1:0] odd_pair_q  [4] [2];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      even_total_q[0] <= (SUM_W'(dc_q) <<< DCT_K_FRAC) + ROUND;
      even_total_q[1] <= even_prod_q[0][0] + even_prod_q[0][1];
      even_total_q[2] <= (SUM_W'(middle_q) <<< DCT_K_FRAC) + ROUND;
      even_total_q[3] <= even_prod_q[1][0] + even_prod_q[1][1];
      for (int i = 0; i < 4; i++) begin
        odd_pair_q[i][0] <= odd_prod_q[i][0] + odd_prod_q[i][1];
        odd_pair_q[i][1] <= odd_prod_q[i][2] + odd_prod_q[i][3];
      end
    end
  end

  // final addition and shift
  logic signed [  SUM_W:0] total [8];
  logic signed [RES_W-1:0] result[8];

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      total[2*i]   = (SUM_W + 1)'(even_total_q[i]);
      total[2*i+1] = (SUM_W + 1)'(odd_pair_q[i][0]) + (SUM_W + 1)'(odd_pair_q[i][1]);
    end
    for (int u = 0; u < 8; u++) begin
      result[u] = total[u][SUM_W-1:SHIFT];
      data_o[u] = OUT_W'(result[u]);
    end
  end

  // checks
  if (RES_W > OUT_W) begin : g_width_error
    $error("jv_xfm_row: result does not fit OUT_W");
  end

  for (genvar i = 0; i < 4; i++) begin : g_check
    `JV_ASSERT(odd_sum_fits_a, valid_o |-> total[2*i+1][SUM_W] == total[2*i+1][SUM_W-1])
  end

endmodule

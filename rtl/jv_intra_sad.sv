`include "jv_assert.svh"

module jv_intra_sad
  import jv_pkg::*;
  import jv_intra_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  jv_neighbors_t                   neighbors_i,
    input  logic           [     PIX_W-1:0] dc_i,
    input  jv_row_t        [BLOCK_ROWS-1:0] source_i,
    output logic                            done_o,
    output jv_intra_mode_e                  mode_o
);

  localparam int unsigned PAIR_SAMPLES = 2 * BLOCK_ROWS;

  typedef logic [NUM_MODES-1:0][PAIR_SAMPLES-1:0][PIX_W-1:0] diff_t;
  typedef logic [NUM_MODES-1:0][PAIR_SUM_W-1:0] pair_sum_t;
  typedef logic [NUM_MODES-1:0][SAD_W-1:0] sad_t;

  // row pairs, the neighbors and source held by the caller from start_i on
  logic busy_q;
  logic [PAIR_W-1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      pair_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      pair_q <= '0;
    end else if (busy_q) begin
      busy_q <= pair_q != PAIR_W'(ROW_PAIRS - 1);
      pair_q <= pair_q + 1'b1;
    end
  end

  // absolute differences of two rows against the four predictors
  diff_t diff;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      logic [ROW_Y_W-1:0] y;
      logic [  PIX_W-1:0] left;
      y = {pair_q, 1'(r)};
      left = neighbors_i.left[y];
      for (int x = 0; x < BLOCK_ROWS; x++) begin
        logic [INV_W:0] gradient;
        logic [NUM_MODES-1:0][PIX_W-1:0] pred;
        logic [PIX_W-1:0] sample;
        gradient = (INV_W + 1)'(left) + (INV_W + 1)'(neighbors_i.above[x]) -
            (INV_W + 1)'(neighbors_i.corner);
        pred[IM_DC] = dc_i;
        pred[IM_HORIZONTAL] = left;
        pred[IM_VERTICAL] = neighbors_i.above[x];
        pred[IM_GRADIENT] = clip_pixel(gradient);
        sample = source_i[y][x];
        for (int m = 0; m < NUM_MODES; m++) begin
          diff[m][8*r+x] = sample > pred[m] ? sample - pred[m] : pred[m] - sample;
        end
      end
    end
  end

  // per-pair sums, then the running sums over the block
  logic diff_valid_q;
  logic diff_first_q;
  logic diff_last_q;
  diff_t diff_q;
  logic sum_valid_q;
  logic sum_first_q;
  logic sum_last_q;
  pair_sum_t sum_q;
  logic total_q;
  sad_t sad_q;
  pair_sum_t pair_sum;

  always_comb begin
    for (int m = 0; m < NUM_MODES; m++) begin
      logic [PAIR_SAMPLES/2-1:0][  PIX_W:0] level1;
      logic [PAIR_SAMPLES/4-1:0][PIX_W+1:0] level2;
      logic [PAIR_SAMPLES/8-1:0][PIX_W+2:0] level3;
      for (int i = 0; i < PAIR_SAMPLES / 2; i++) begin
        level1[i] = (PIX_W + 1)'(diff_q[m][2*i]) + (PIX_W + 1)'(diff_q[m][2*i+1]);
      end
      for (int i = 0; i < PAIR_SAMPLES / 4; i++) begin
        level2[i] = (PIX_W + 2)'(level1[2*i]) + (PIX_W + 2)'(level1[2*i+1]);
      end
      for (int i = 0; i < PAIR_SAMPLES / 8; i++) begin
        level3[i] = (PIX_W + 3)'(level2[2*i]) + (PIX_W + 3)'(level2[2*i+1]);
      end
      pair_sum[m] = PAIR_SUM_W'(level3[0]) + PAIR_SUM_W'(level3[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
      diff_first_q <= 1'b0;
      diff_last_q <= 1'b0;
      sum_valid_q <= 1'b0;
      sum_first_q <= 1'b0;
      sum_last_q <= 1'b0;
      total_q <= 1'b0;
    end else begin
      diff_valid_q <= busy_q;
      diff_first_q <= busy_q && pair_q == '0;
      diff_last_q <= busy_q && pair_q == PAIR_W'(ROW_PAIRS - 1);
      sum_valid_q <= diff_valid_q;
      sum_first_q <= diff_first_q;
      sum_last_q <= diff_last_q;
      total_q <= sum_valid_q && sum_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      diff_q <= diff;
    end
    if (diff_valid_q) begin
      sum_q <= pair_sum;
    end
    if (sum_valid_q) begin
      for (int m = 0; m < NUM_MODES; m++) begin
        sad_q[m] <= (sum_first_q ? '0 : sad_q[m]) + SAD_W'(sum_q[m]);
      end
    end
  end

  // smallest sum among the available modes, the lower mode on a tie
  logic [NUM_MODES-1:0] available;
  jv_intra_mode_e best;

  assign available = {
    neighbors_i.has_above && neighbors_i.has_left, neighbors_i.has_above, neighbors_i.has_left, 1'b1
  };

  always_comb begin
    best = IM_DC;
    for (int m = 1; m < NUM_MODES; m++) begin
      if (available[m] && sad_q[m] < sad_q[best]) begin
        best = jv_intra_mode_e'(m);
      end
    end
  end

  logic done_q;
  jv_intra_mode_e mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      mode_q <= IM_DC;
    end else begin
      done_q <= total_q;
      if (total_q) begin
        mode_q <= best;
      end
    end
  end

  assign done_o = done_q;
  assign mode_o = mode_q;

  // checks
  `JV_ASSERT_NEVER(restart_a, start_i && (busy_q || diff_valid_q || sum_valid_q || total_q))
  `JV_ASSERT(mode_available_a, done_o |-> available[mode_o])
  `JV_ASSERT_KNOWN(done_known_a, done_o)

endmodule

`include "jv_assert.svh"

module jv_md_band
  import jv_pkg::*;
#(
    parameter int unsigned COLS = MAX_MB_COLS,
    localparam int unsigned CHECK_LATENCY = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        begin_i,
    input  logic                        intra_i,
    input  logic        [REFRESH_W-1:0] width_i,
    input  logic        [    MCU_W-1:0] cols_i,
    input  logic                        chk_valid_i,
    input  logic        [    MCU_W-1:0] chk_x_i,
    input  logic signed [     MV_W-1:0] chk_mv_x_i,
    output logic                        chk_valid_o,
    output logic                        chk_skip_ok_o,
    output logic                        chk_inter_ok_o,
    input  logic        [    MCU_W-1:0] left_x_i,
    output logic                        left_ok_o,
    output logic        [     COLS-1:0] left_map_o,
    output jv_band_t                    band_o
);

  // records are read as even and odd banks of PAIR_SPAN entries, padded past COLS
  localparam int unsigned PAIR_IDX_W = COLS > 2 ? $clog2(COLS) - 1 : 1;
  localparam int unsigned PAIR_SPAN = 2 ** PAIR_IDX_W;
  localparam int unsigned COL_IDX_W = PAIR_IDX_W + 1;
  localparam int unsigned COL_SPAN = 2 * PAIR_SPAN;
  localparam int unsigned SPAN_BITS = COL_SPAN * SEQ_W;
  localparam int unsigned MB_SHIFT = $clog2(MB_SIZE);
  localparam int unsigned COL_SUM_W = MCU_W + 3;
  localparam int unsigned LOW_W = COL_IDX_W / 2;
  localparam int unsigned HIGH_W = COL_IDX_W - LOW_W;
  localparam int unsigned LOW_SPAN = 2 ** LOW_W;
  localparam int unsigned HIGH_SPAN = 2 ** HIGH_W;

  // a is no older than b
  function automatic logic no_older(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] distance;
    distance = a - b;
    return !distance[SEQ_W-1];
  endfunction

  // x < value for every column x, from compares of the upper and lower halves of x
  function automatic logic [COLS-1:0] below(logic [MCU_W-1:0] value);
    logic [COLS-1:0] result;
    logic [HIGH_SPAN-1:0] high_below;
    logic [HIGH_SPAN-1:0] high_equal;
    logic [LOW_SPAN-1:0] low_below;
    logic beyond;
    beyond = value >= MCU_W'(COL_SPAN);
    for (int h = 0; h < HIGH_SPAN; h++) begin
      high_below[h] = HIGH_W'(h) < value[COL_IDX_W-1:LOW_W];
      high_equal[h] = HIGH_W'(h) == value[COL_IDX_W-1:LOW_W];
    end
    for (int l = 0; l < LOW_SPAN; l++) begin
      low_below[l] = LOW_W'(l) < value[LOW_W-1:0];
    end
    for (int x = 0; x < COLS; x++) begin
      result[x] = beyond || high_below[x/LOW_SPAN] || (high_equal[x/LOW_SPAN] && low_below[x%LOW_SPAN]);
    end
    return result;
  endfunction

  // clamped column of a signed column sum
  function automatic logic [MCU_W-1:0] clamp_col(logic signed [COL_SUM_W-1:0] col,
                                                 logic [MCU_W-1:0] cols, logic [MCU_W-1:0] last);
    logic [MCU_W-1:0] clamped;
    if (col < 0) begin
      clamped = '0;
    end else if (col >= $signed({3'b000, cols})) begin
      clamped = last;
    end else begin
      clamped = col[MCU_W-1:0];
    end
    return clamped;
  endfunction

  // band of the accepted frame
  // both candidate band ends are clamped and decoded before the wrap compare selects one, and
  // the band start is the previous band end, held in a register
  jv_band_t band_q;
  logic restart_q;
  logic rule_off_q;
  logic [MCU_W-1:0] next_q;
  logic every;
  logic wrap;
  logic [MCU_W-1:0] first;
  logic [MCU_W-1:0] step_sum;
  logic [MCU_W-1:0] end_sum;
  logic [MCU_W-1:0] wrap_end;
  logic [MCU_W-1:0] step_end;
  logic [COLS-1:0] below_next;
  logic [COLS-1:0] below_wrap;
  logic [COLS-1:0] below_step;
  logic [COLS-1:0] hit;

  assign every = intra_i || width_i == '0;
  assign wrap = restart_q || next_q >= cols_i;
  assign first = wrap ? '0 : next_q;
  assign step_sum = next_q + MCU_W'(width_i);
  assign end_sum = wrap ? MCU_W'(width_i) : step_sum;
  assign wrap_end = MCU_W'(width_i) < cols_i ? MCU_W'(width_i) : cols_i;
  assign step_end = step_sum < cols_i ? step_sum : cols_i;
  assign below_next = below(next_q);
  assign below_wrap = below(wrap_end);
  assign below_step = below(step_end);

  always_comb begin
    for (int x = 0; x < COLS; x++) begin
      if (wrap) begin
        hit[x] = every || below_wrap[x];
      end else begin
        hit[x] = every || (!below_next[x] && below_step[x]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_q <= '0;
      restart_q <= 1'b1;
      rule_off_q <= 1'b0;
      next_q <= '0;
    end else if (begin_i) begin
      band_q.band <= !every;
      band_q.first <= first;
      band_q.seq <= band_q.seq + 1'b1;
      restart_q <= every;
      rule_off_q <= width_i == '0;
      next_q <= end_sum;
    end
  end

  assign band_o = band_q;

  // refresh records
  // R_cur differs from R_ref only in the band of the current frame, where it holds that frame's
  // sequence number, so R_cur is kept as R_ref and one band flag per column
  logic [COLS-1:0][SEQ_W-1:0] ref_q;
  logic [COLS-1:0] fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q   <= '0;
      fresh_q <= '0;
    end else if (begin_i) begin
      for (int x = 0; x < COLS; x++) begin
        if (fresh_q[x]) begin
          ref_q[x] <= band_q.seq;
        end
      end
      fresh_q <= hit;
    end
  end

  logic [ COL_SPAN-1:0][SEQ_W-1:0] ref_span;
  logic [ COL_SPAN-1:0]            fresh_span;
  logic [PAIR_SPAN-1:0][SEQ_W-1:0] ref_even;
  logic [PAIR_SPAN-1:0][SEQ_W-1:0] ref_odd;

  assign ref_span   = SPAN_BITS'(ref_q);
  assign fresh_span = COL_SPAN'(fresh_q);

  always_comb begin
    for (int j = 0; j < PAIR_SPAN; j++) begin
      ref_even[j] = ref_span[2*j];
      ref_odd[j]  = ref_span[2*j+1];
    end
  end

  // first stage: clamped columns of the luma prediction
  logic s1_valid_q;
  logic [COL_IDX_W-1:0] s1_left_q;
  logic [COL_IDX_W-1:0] s1_right_q;
  logic [COL_IDX_W-1:0] s1_x_q;
  logic signed [COL_SUM_W-1:0] left_sum;
  logic signed [COL_SUM_W-1:0] right_sum;
  logic [MCU_W-1:0] last_col;

  assign left_sum  = $signed({3'b000, chk_x_i}) + COL_SUM_W'(chk_mv_x_i >>> MB_SHIFT);
  assign right_sum = left_sum + COL_SUM_W'(|chk_mv_x_i[MB_SHIFT-1:0]);
  assign last_col  = cols_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= chk_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_valid_i) begin
      s1_left_q  <= COL_IDX_W'(clamp_col(left_sum, cols_i, last_col));
      s1_right_q <= COL_IDX_W'(clamp_col(right_sum, cols_i, last_col));
      s1_x_q     <= COL_IDX_W'(chk_x_i);
    end
  end

  // second stage: record reads and compares
  // the two columns are equal or adjacent, so one lies in each bank when they differ
  logic [COL_IDX_W-1:0] even_col;
  logic [COL_IDX_W-1:0] odd_col;
  logic [SEQ_W-1:0] even_ref;
  logic [SEQ_W-1:0] odd_ref;
  logic [SEQ_W-1:0] own_ref;
  logic own_fresh;
  logic [SEQ_W-1:0] own_cur;
  logic even_ok;
  logic odd_ok;

  assign even_col = s1_left_q[0] ? s1_right_q : s1_left_q;
  assign odd_col = s1_left_q[0] ? s1_left_q : s1_right_q;
  assign even_ref = ref_even[even_col[COL_IDX_W-1:1]];
  assign odd_ref = ref_odd[odd_col[COL_IDX_W-1:1]];
  assign own_ref = ref_span[s1_x_q];
  assign own_fresh = fresh_span[s1_x_q];
  assign own_cur = own_fresh ? band_q.seq : own_ref;
  assign even_ok = even_col[0] || no_older(even_ref, own_cur);
  assign odd_ok = !odd_col[0] || no_older(odd_ref, own_cur);

  logic valid_q;
  logic skip_ok_q;
  logic inter_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      skip_ok_q <= 1'b0;
      inter_ok_q <= 1'b0;
    end else begin
      valid_q <= s1_valid_q;
      skip_ok_q <= s1_valid_q && (rule_off_q || no_older(own_ref, own_cur));
      inter_ok_q <= s1_valid_q && (rule_off_q || (even_ok && odd_ok));
    end
  end

  assign chk_valid_o = valid_q;
  assign chk_skip_ok_o = skip_ok_q;
  assign chk_inter_ok_o = inter_ok_q;

  // left availability
  // kept as one bit per column, because left_x_i leaves no time for a record read. a column
  // entering the band passes only when its left neighbour enters too, and one staying out
  // passes when its left neighbour enters, because no record falls 2^9 frames behind another.
  // column 0 and the columns past the frame are kept clear, because the bits leave as the left
  // map of the frame header. a size change is an intra frame, which sets every column again
  logic [COLS-1:0] left_q;
  logic [COLS-1:0] in_frame;
  logic [COL_SPAN-1:0] left_span;
  logic left_ok_q;

  assign in_frame = below(cols_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= ~COLS'(1);
    end else if (begin_i) begin
      left_q[0] <= 1'b0;
      for (int x = 1; x < COLS; x++) begin
        left_q[x] <= in_frame[x] && (hit[x-1] || (!hit[x] && left_q[x]));
      end
    end
  end

  assign left_span  = COL_SPAN'(left_q);
  assign left_map_o = left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_ok_q <= 1'b0;
    end else begin
      left_ok_q <= left_x_i != '0 && (rule_off_q || left_span[left_x_i[COL_IDX_W-1:0]]);
    end
  end

  assign left_ok_o = left_ok_q;

  // checks
`ifndef SYNTHESIS
  logic begun_q;
  logic [MCU_W-1:0] cols_q;
  logic [COLS-1:0][SEQ_W-1:0] cur;
  logic [COLS-1:0][SEQ_W-1:0] cur_next;
  logic answer_in_band_q;
  logic answer_rule_off_q;
  logic lagging;
  logic left_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begun_q <= 1'b0;
      cols_q  <= '0;
    end else if (begin_i) begin
      begun_q <= 1'b1;
      cols_q  <= cols_i;
    end
  end

  // band and rule of the frame whose records the second stage reads
  always_ff @(posedge clk_i) begin
    answer_in_band_q  <= band_q.band && MCU_W'(s1_x_q) >= band_q.first && MCU_W'(s1_x_q) < next_q;
    answer_rule_off_q <= rule_off_q;
  end

  always_comb begin
    lagging = 1'b0;
    left_wrong = 1'b0;
    for (int x = 0; x < COLS; x++) begin
      cur[x] = fresh_q[x] ? band_q.seq : ref_q[x];
      cur_next[x] = hit[x] ? band_q.seq + 1'b1 : cur[x];
      if (MCU_W'(x) < cols_q && !no_older(band_q.seq, cur[x])) begin
        lagging = 1'b1;
      end
      if (x >= 1 && MCU_W'(x) < cols_q && left_q[x] != no_older(cur[x-1], cur[x])) begin
        left_wrong = 1'b1;
      end
    end
  end

  `JV_ASSERT_NEVER(check_before_begin_a, !begun_q && !begin_i && chk_valid_i)
  `JV_ASSERT_NEVER(band_skip_a, chk_valid_o && answer_in_band_q && chk_skip_ok_o)
  `JV_ASSERT_NEVER(record_lag_a, lagging)
  `JV_ASSERT_NEVER(left_bits_a, left_wrong)
  `JV_ASSERT_NEVER(left_outside_a, left_q[0] || (begun_q && (left_q & ~below(cols_q)) != '0))
  `JV_ASSERT(ref_copy_a, begin_i |=> ref_q == $past(cur))
  `JV_ASSERT(cur_update_a, begin_i |=> cur == $past(cur_next))
`endif

  `JV_ASSERT_KNOWN(begin_known_a, begin_i)
  `JV_ASSERT_KNOWN(chk_valid_known_a, chk_valid_i)
  `JV_ASSERT(begin_cols_a, begin_i |-> cols_i != '0 && cols_i <= MCU_W'(COLS))
  `JV_ASSERT(chk_x_a, chk_valid_i |-> chk_x_i < cols_i)
  `JV_ASSERT(seq_step_a, begin_i |=> band_o.seq == $past(band_o.seq) + 1'b1)
  `JV_ASSERT(record_hold_a, !begin_i |=> $stable(ref_q) && $stable(fresh_q) && $stable(left_q))
  `JV_ASSERT(latency_a, chk_valid_i |-> ##CHECK_LATENCY chk_valid_o)
  `JV_ASSERT(latency_idle_a, !chk_valid_i |-> ##CHECK_LATENCY !chk_valid_o)
  `JV_ASSERT_NEVER(result_idle_a, !chk_valid_o && (chk_skip_ok_o || chk_inter_ok_o))
  `JV_ASSERT_NEVER(rule_off_a,
                   chk_valid_o && answer_rule_off_q && !(chk_skip_ok_o && chk_inter_ok_o))
  `JV_ASSERT(left_rule_off_a, rule_off_q && left_x_i != '0 |=> left_ok_o)
  `JV_ASSERT_NEVER(span_order_a, s1_valid_q && s1_right_q < s1_left_q)
  `JV_ASSERT_NEVER(span_width_a, s1_valid_q && MCU_W'(s1_right_q) > MCU_W'(s1_left_q) + 1'b1)

endmodule

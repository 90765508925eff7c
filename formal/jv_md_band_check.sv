`include "jv_assert.svh"
`include "jv_check.svh"

module jv_md_band_check
  import jv_pkg::*;
#(
    parameter int unsigned COLS = MAX_MB_COLS,
    parameter int unsigned LATENCY = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        begin_i,
    input logic                        intra_i,
    input logic        [REFRESH_W-1:0] width_i,
    input logic        [    MCU_W-1:0] cols_i,
    input logic                        chk_valid_i,
    input logic        [    MCU_W-1:0] chk_x_i,
    input logic signed [     MV_W-1:0] chk_mv_x_i,
    input logic        [    MCU_W-1:0] left_x_i,
    input logic                        result_valid_i,
    input logic                        skip_ok_i,
    input logic                        inter_ok_i,
    input logic                        left_ok_i,
    input logic        [     COLS-1:0] left_map_i,
    input jv_band_t                    band_i
);

  localparam int unsigned SUM_W = 24;
  localparam int unsigned HALF = 2 ** (SEQ_W - 1);

  // record a is no older than record b
  function automatic logic no_older(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] distance;
    distance = a - b;
    return distance < SEQ_W'(HALF);
  endfunction

  // band of the frame accepted at this begin
  logic restart_q;
  logic [MCU_W-1:0] first_q;
  logic [REFRESH_W-1:0] width_q;
  logic [SEQ_W-1:0] seq_q;
  logic [MCU_W-1:0] cols_q;
  logic begun_q;
  logic [MCU_W:0] step;
  logic [MCU_W-1:0] first;
  logic [SEQ_W-1:0] seq_next;
  logic [COLS-1:0] band;

  assign step = {1'b0, first_q} + (MCU_W + 1)'(width_q);
  assign first = restart_q || step >= {1'b0, cols_i} ? '0 : step[MCU_W-1:0];
  assign seq_next = seq_q + 1'b1;

  always_comb begin
    for (int x = 0; x < COLS; x++) begin
      band[x] = intra_i || width_i == '0 ||
          (MCU_W'(x) >= first && (MCU_W + 1)'(x) < {1'b0, first} + (MCU_W + 1)'(width_i) &&
           MCU_W'(x) < cols_i);
    end
  end

  // refresh records
  logic [COLS-1:0][SEQ_W-1:0] ref_q;
  logic [COLS-1:0][SEQ_W-1:0] cur_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b1;
      first_q   <= '0;
      width_q   <= '0;
      seq_q     <= '0;
      cols_q    <= '0;
      begun_q   <= 1'b0;
      ref_q     <= '0;
      cur_q     <= '0;
    end else if (begin_i) begin
      restart_q <= intra_i || width_i == '0;
      first_q   <= first;
      width_q   <= width_i;
      seq_q     <= seq_next;
      cols_q    <= cols_i;
      begun_q   <= 1'b1;
      ref_q     <= cur_q;
      for (int x = 0; x < COLS; x++) begin
        if (band[x]) begin
          cur_q[x] <= seq_next;
        end
      end
    end
  end

  // request, read against the records one cycle later
  logic [MCU_W-1:0] request_x_q;
  logic signed [MV_W-1:0] request_mv_q;

  always_ff @(posedge clk_i) begin
    if (chk_valid_i) begin
      request_x_q  <= chk_x_i;
      request_mv_q <= chk_mv_x_i;
    end
  end

  // luma columns read by the prediction, sample columns clamped to the frame
  function automatic logic signed [SUM_W-1:0] clamp(logic signed [SUM_W-1:0] value,
                                                    logic signed [SUM_W-1:0] high);
    logic signed [SUM_W-1:0] result;
    result = value;
    if (value < 0) begin
      result = '0;
    end else if (value > high) begin
      result = high;
    end
    return result;
  endfunction

  logic signed [SUM_W-1:0] sample_left;
  logic signed [SUM_W-1:0] sample_last;
  logic signed [SUM_W-1:0] left_column;
  logic signed [SUM_W-1:0] right_column;
  logic [SEQ_W-1:0] own;
  logic skip_expected;
  logic inter_expected;

  assign sample_left  = SUM_W'(MB_SIZE) * $signed({1'b0, request_x_q}) + SUM_W'(request_mv_q);
  assign sample_last  = SUM_W'(MB_SIZE) * $signed({1'b0, cols_q}) - SUM_W'(1);
  assign left_column  = clamp(sample_left, sample_last) / SUM_W'(MB_SIZE);
  assign right_column = clamp(sample_left + SUM_W'(MB_SIZE - 1), sample_last) / SUM_W'(MB_SIZE);

  // a frame with W = 0 applies neither rule
  always_comb begin
    own = '0;
    for (int x = 0; x < COLS; x++) begin
      if (MCU_W'(x) == request_x_q) begin
        own = cur_q[x];
      end
    end
    skip_expected  = 1'b1;
    inter_expected = 1'b1;
    for (int c = 0; c < COLS; c++) begin
      if (MCU_W'(c) == request_x_q && !no_older(ref_q[c], own)) begin
        skip_expected = 1'b0;
      end
      if (SUM_W'(c) >= left_column && SUM_W'(c) <= right_column && !no_older(ref_q[c], own)) begin
        inter_expected = 1'b0;
      end
    end
    if (width_q == '0) begin
      skip_expected  = 1'b1;
      inter_expected = 1'b1;
    end
  end

  // left rule, over R_cur after the last verdict
  logic [COLS-1:0] left_expected;
  logic left_asked;
  logic left_due_q;
  logic left_answer_q;

  always_comb begin
    left_expected = '0;
    left_asked = 1'b0;
    for (int x = 1; x < COLS; x++) begin
      left_expected[x] = MCU_W'(x) < cols_q && no_older(cur_q[x-1], cur_q[x]);
      if (MCU_W'(x) == left_x_i) begin
        left_asked = left_expected[x];
      end
    end
  end

  // the rule is not asked in the cycle of begin_i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_due_q <= 1'b0;
    end else begin
      left_due_q <= begun_q && !begin_i;
    end
  end

  always_ff @(posedge clk_i) begin
    left_answer_q <= left_asked;
  end

  // answers by the column rule over the clamped luma columns
  jv_md_answer_check #(
      .LATENCY(LATENCY)
  ) u_answer_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (chk_valid_i),
      .skip_expected_i (skip_expected),
      .inter_expected_i(inter_expected),
      .result_valid_i  (result_valid_i),
      .skip_ok_i       (skip_ok_i),
      .inter_ok_i      (inter_ok_i)
  );

  // exact left rule, asked and as the header map
  `JV_CHECK(left_exact_a, !left_due_q || left_ok_i == left_answer_q)
  `JV_CHECK(left_map_exact_a, !begun_q || left_map_i == left_expected)

  // first column and sequence number of the last accepted link frame
  `JV_CHECK(band_first_a, band_i.first == first_q)
  `JV_CHECK(band_seq_a, band_i.seq == seq_q)
  `JV_CHECK(band_flag_a, band_i.band == (begun_q && !restart_q))

endmodule

`undef JV_CHECK

bind jv_md_band jv_md_band_check #(
    .COLS   (COLS),
    .LATENCY(CHECK_LATENCY)
) u_band_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .begin_i       (begin_i),
    .intra_i       (intra_i),
    .width_i       (width_i),
    .cols_i        (cols_i),
    .chk_valid_i   (chk_valid_i),
    .chk_x_i       (chk_x_i),
    .chk_mv_x_i    (chk_mv_x_i),
    .left_x_i      (left_x_i),
    .result_valid_i(chk_valid_o),
    .skip_ok_i     (chk_skip_ok_o),
    .inter_ok_i    (chk_inter_ok_o),
    .left_ok_i     (left_ok_o),
    .left_map_i    (left_map_o),
    .band_i        (band_o)
);

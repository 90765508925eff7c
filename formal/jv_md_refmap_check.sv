module jv_md_refmap_check
  import jv_pkg::*;
#(
    parameter int unsigned ROWS = MAX_MB_ROWS,
    parameter int unsigned MARKS = 4,
    parameter int unsigned LATENCY = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    begin_i,
    input logic        [MCU_W-1:0] rows_i,
    input jv_rows_t    [MARKS-1:0] mark_i,
    input jv_rows_t                clear_i,
    input logic                    clear_all_i,
    input logic                    chk_valid_i,
    input logic        [MCU_W-1:0] chk_y_i,
    input logic signed [ MV_W-1:0] chk_mv_y_i,
    input logic                    result_valid_i,
    input logic                    skip_ok_i,
    input logic                    inter_ok_i
);

  localparam int unsigned SUM_W = 24;

  // rows named by this cycle's marks
  logic [ROWS-1:0] marked;

  always_comb begin
    marked = '0;
    for (int s = 0; s < MARKS; s++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (mark_i[s].valid && mark_i[s].first <= MCU_W'(r) && MCU_W'(r) <= mark_i[s].last) begin
          marked[r] = 1'b1;
        end
      end
    end
  end

  // rows that a loss report makes invalid at once, until the next begin
  logic [ROWS-1:0] lost;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      lost[r] = clear_all_i || (clear_i.valid && MCU_W'(r) >= clear_i.first &&
          MCU_W'(r) <= clear_i.last);
    end
  end

  // reference map, all rows invalid after reset and rebuilt at each begin
  logic [ROWS-1:0] valid_q;
  logic [ROWS-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      pending_q <= '0;
    end else if (begin_i) begin
      valid_q   <= ~pending_q;
      pending_q <= marked;
    end else begin
      valid_q   <= valid_q & ~lost;
      pending_q <= pending_q | marked;
    end
  end

  // request, read against the map one cycle later
  logic [MCU_W-1:0] request_y_q;
  logic signed [MV_W-1:0] request_mv_q;
  logic [MCU_W-1:0] request_rows_q;

  always_ff @(posedge clk_i) begin
    if (chk_valid_i) begin
      request_y_q    <= chk_y_i;
      request_mv_q   <= chk_mv_y_i;
      request_rows_q <= rows_i;
    end
  end

  // luma rows read by the prediction, sample rows clamped to the frame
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

  logic signed [SUM_W-1:0] sample_top;
  logic signed [SUM_W-1:0] sample_last;
  logic signed [SUM_W-1:0] top_row;
  logic signed [SUM_W-1:0] bottom_row;
  logic skip_expected;
  logic inter_expected;

  assign sample_top = SUM_W'(MB_SIZE) * $signed({1'b0, request_y_q}) + SUM_W'(request_mv_q);
  assign sample_last = SUM_W'(MB_SIZE) * $signed({1'b0, request_rows_q}) - SUM_W'(1);
  assign top_row = clamp(sample_top, sample_last) / SUM_W'(MB_SIZE);
  assign bottom_row = clamp(sample_top + SUM_W'(MB_SIZE - 1), sample_last) / SUM_W'(MB_SIZE);

  always_comb begin
    skip_expected  = 1'b0;
    inter_expected = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      if (MCU_W'(r) == request_y_q) begin
        skip_expected = valid_q[r];
      end
      if (SUM_W'(r) >= top_row && SUM_W'(r) <= bottom_row && !valid_q[r]) begin
        inter_expected = 1'b0;
      end
    end
  end

  // answers allowed exactly when every row read is valid in the map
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

endmodule

bind jv_md_refmap jv_md_refmap_check #(
    .ROWS   (ROWS),
    .MARKS  (MARKS),
    .LATENCY(CHECK_LATENCY)
) u_refmap_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .begin_i       (begin_i),
    .rows_i        (rows_i),
    .mark_i        (mark_i),
    .clear_i       (clear_i),
    .clear_all_i   (clear_all_i),
    .chk_valid_i   (chk_valid_i),
    .chk_y_i       (chk_y_i),
    .chk_mv_y_i    (chk_mv_y_i),
    .result_valid_i(chk_valid_o),
    .skip_ok_i     (chk_skip_ok_o),
    .inter_ok_i    (chk_inter_ok_o)
);

`include "jv_assert.svh"

module jv_md_refmap
  import jv_pkg::*;
#(
    parameter int unsigned ROWS = MAX_MB_ROWS,
    localparam int unsigned MARKS = 4,
    localparam int unsigned CHECK_LATENCY = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    begin_i,
    input  logic        [MCU_W-1:0] rows_i,
    input  jv_rows_t    [MARKS-1:0] mark_i,
    input  jv_rows_t                clear_i,
    input  logic                    clear_all_i,
    input  logic                    chk_valid_i,
    input  logic        [MCU_W-1:0] chk_y_i,
    input  logic signed [ MV_W-1:0] chk_mv_y_i,
    output logic                    chk_valid_o,
    output logic                    chk_skip_ok_o,
    output logic                    chk_inter_ok_o
);

  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned ROW_SPAN = 2 ** ROW_IDX_W;
  localparam int unsigned MB_SHIFT = $clog2(MB_SIZE);
  localparam int unsigned ROW_SUM_W = MCU_W + 3;

  // clamped row of a signed row sum
  function automatic logic [MCU_W-1:0] clamp_row(logic signed [ROW_SUM_W-1:0] row,
                                                 logic [MCU_W-1:0] last);
    logic [MCU_W-1:0] clamped;
    if (row < 0) begin
      clamped = '0;
    end else if (row > $signed({3'b000, last})) begin
      clamped = last;
    end else begin
      clamped = row[MCU_W-1:0];
    end
    return clamped;
  endfunction

  // marks and live clears decoded to rows
  logic [ROWS-1:0] hit;
  logic [ROWS-1:0] cleared;

  always_comb begin
    hit = '0;
    cleared = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int s = 0; s < MARKS; s++) begin
        if (mark_i[s].valid && mark_i[s].first <= MCU_W'(r) && MCU_W'(r) <= mark_i[s].last) begin
          hit[r] = 1'b1;
        end
      end
      if (clear_i.valid && clear_i.first <= MCU_W'(r) && MCU_W'(r) <= clear_i.last) begin
        cleared[r] = 1'b1;
      end
    end
  end

  // map and pending rows
  logic [ROWS-1:0] map_q;
  logic [ROWS-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q <= '0;
      pending_q <= '0;
    end else if (begin_i) begin
      map_q <= ~pending_q;
      pending_q <= hit;
    end else begin
      map_q <= clear_all_i ? '0 : map_q & ~cleared;
      pending_q <= pending_q | hit;
    end
  end

  // first stage: unclamped top row
  logic s1_valid_q;
  logic signed [ROW_SUM_W-1:0] s1_top_q;
  logic s1_frac_q;
  logic [MCU_W-1:0] s1_y_q;
  logic [MCU_W-1:0] s1_last_q;
  logic signed [ROW_SUM_W-1:0] top_sum;

  assign top_sum = $signed({3'b000, chk_y_i}) + ROW_SUM_W'(chk_mv_y_i >>> MB_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= chk_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_valid_i) begin
      s1_top_q  <= top_sum;
      s1_frac_q <= |chk_mv_y_i[MB_SHIFT-1:0];
      s1_y_q    <= chk_y_i;
      s1_last_q <= rows_i - 1'b1;
    end
  end

  // second stage: clamp and map read
  // the luma rows span at most two MB rows, so the range test reads the top and bottom rows only
  logic signed [ROW_SUM_W-1:0] bottom_sum;
  logic [MCU_W-1:0] top_row;
  logic [MCU_W-1:0] bottom_row;
  logic [ROW_SPAN-1:0] map_span;
  logic top_ok;
  logic bottom_ok;
  logic own_ok;

  assign bottom_sum = s1_top_q + ROW_SUM_W'(s1_frac_q);
  assign top_row = clamp_row(s1_top_q, s1_last_q);
  assign bottom_row = clamp_row(bottom_sum, s1_last_q);
  assign map_span = ROW_SPAN'(map_q);
  assign top_ok = top_row < MCU_W'(ROWS) && map_span[top_row[ROW_IDX_W-1:0]];
  assign bottom_ok = bottom_row < MCU_W'(ROWS) && map_span[bottom_row[ROW_IDX_W-1:0]];
  assign own_ok = s1_y_q < MCU_W'(ROWS) && map_span[s1_y_q[ROW_IDX_W-1:0]];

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
      skip_ok_q <= s1_valid_q && own_ok;
      inter_ok_q <= s1_valid_q && top_ok && bottom_ok;
    end
  end

  assign chk_valid_o = valid_q;
  assign chk_skip_ok_o = skip_ok_q;
  assign chk_inter_ok_o = inter_ok_q;

  // checks
`ifndef SYNTHESIS
  logic begun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begun_q <= 1'b0;
    end else if (begin_i) begin
      begun_q <= 1'b1;
    end
  end

  `JV_ASSERT_NEVER(map_before_begin_a, !begun_q && map_q != '0)
`endif

  `JV_ASSERT_KNOWN(begin_known_a, begin_i)
  `JV_ASSERT_KNOWN(chk_valid_known_a, chk_valid_i)
  `JV_ASSERT(chk_rows_a, chk_valid_i |-> rows_i != '0 && rows_i <= MCU_W'(ROWS))
  `JV_ASSERT(chk_y_a, chk_valid_i |-> chk_y_i < rows_i)
  `JV_ASSERT(rebuild_a, begin_i |=> map_q == ~$past(pending_q) && pending_q == $past(hit))
  `JV_ASSERT(map_hold_a, !begin_i && !clear_all_i |=> map_q == ($past(map_q) & ~$past(cleared)))
  `JV_ASSERT(map_cleared_a, !begin_i && clear_all_i |=> map_q == '0)
  `JV_ASSERT_NEVER(begin_clear_a, begin_i && (clear_i.valid || clear_all_i))
  `JV_ASSERT(clear_order_a, clear_i.valid |-> clear_i.first <= clear_i.last)
  `JV_ASSERT(clear_bound_a, clear_i.valid |-> clear_i.last < MCU_W'(ROWS))
  `JV_ASSERT(pending_keep_a, !begin_i |=> (pending_q & $past(pending_q)) == $past(pending_q))
  `JV_ASSERT(pending_mark_a, 1'b1 |=> (pending_q & $past(hit)) == $past(hit))
  `JV_ASSERT(latency_a, chk_valid_i |-> ##CHECK_LATENCY chk_valid_o)
  `JV_ASSERT(latency_idle_a, !chk_valid_i |-> ##CHECK_LATENCY !chk_valid_o)
  `JV_ASSERT_NEVER(result_idle_a, !chk_valid_o && (chk_skip_ok_o || chk_inter_ok_o))
  `JV_ASSERT_NEVER(span_order_a, s1_valid_q && bottom_row < top_row)
  `JV_ASSERT_NEVER(span_width_a, s1_valid_q && bottom_row > top_row + 1'b1)

  for (genvar s = 0; s < MARKS; s++) begin : g_mark_check
    `JV_ASSERT(mark_order_a, mark_i[s].valid |-> mark_i[s].first <= mark_i[s].last)
    `JV_ASSERT(mark_bound_a, mark_i[s].valid |-> mark_i[s].last < MCU_W'(ROWS))
  end

endmodule

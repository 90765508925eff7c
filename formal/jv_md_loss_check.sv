`include "jv_assert.svh"
`include "jv_check.svh"

// one report is outstanding at a time, from its transfer until pending_o falls
module jv_md_loss_check
  import jv_pkg::*;
#(
    parameter int unsigned ROWS = MAX_MB_ROWS
) (
    input logic     clk_i,
    input logic     rst_ni,
    input jv_desc_t desc_i,
    input logic     frame_begin_i,
    input logic     verdict_valid_i,
    input logic     verdict_reject_i,
    input logic     accept_intra_i,
    input logic     loss_valid_i,
    input logic     loss_ready_i,
    input jv_loss_t loss_i,
    input logic     pending_i,
    input jv_rows_t clear_i,
    input jv_rows_t mark_i
);

  localparam int unsigned WIDE_W = 24;
  localparam int unsigned AGE_LIMIT = 2 ** (AGE_W - 1);

  // history, entry 0 the frame accepted last, aged at every frame start
  logic [HIST_LEN-1:0] valid_q;
  logic [HIST_LEN-1:0][AGE_W-1:0] age_q;
  logic [HIST_LEN-1:0][MCU_W-1:0] rows_q;
  logic [HIST_LEN-1:0][MCU_W-1:0] slice_rows_q;
  logic [HIST_LEN-1:0][MCU_W-1:0] range_q;
  logic [HIST_LEN-1:0] intra_q;
  logic link_accept;

  assign link_accept = verdict_valid_i && !verdict_reject_i && desc_i.mode == MODE_LINK;

  function automatic logic [AGE_W-1:0] older_by_one(logic [AGE_W-1:0] age);
    return age == AGE_W'(AGE_LIMIT) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (link_accept) begin
      valid_q <= {valid_q[HIST_LEN-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_begin_i) begin
      for (int e = 0; e < HIST_LEN; e++) begin
        age_q[e] <= older_by_one(age_q[e]);
      end
    end else if (link_accept) begin
      age_q <= {age_q[HIST_LEN-2:0], AGE_W'(0)};
      rows_q <= {rows_q[HIST_LEN-2:0], desc_i.mcu_rows};
      slice_rows_q <= {
        slice_rows_q[HIST_LEN-2:0],
        desc_i.rows_per_slice < desc_i.mcu_rows ? desc_i.rows_per_slice : desc_i.mcu_rows
      };
      range_q <= {
        range_q[HIST_LEN-2:0], (MCU_W'(desc_i.vrange) + MCU_W'(MB_SIZE - 1)) / MCU_W'(MB_SIZE)
      };
      intra_q <= {intra_q[HIST_LEN-2:0], accept_intra_i};
    end
  end

  // the outstanding report
  logic outstanding_q;
  jv_loss_t report_q;
  logic cleared_q;
  logic marked_q;
  logic done;

  assign done = outstanding_q && !pending_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      cleared_q <= 1'b0;
      marked_q <= 1'b0;
    end else if (loss_valid_i && loss_ready_i) begin
      outstanding_q <= 1'b1;
      cleared_q <= 1'b0;
      marked_q <= 1'b0;
    end else if (done) begin
      outstanding_q <= 1'b0;
    end else begin
      cleared_q <= cleared_q || clear_i.valid;
      marked_q  <= marked_q || mark_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loss_valid_i && loss_ready_i) begin
      report_q <= loss_i;
    end
  end

  // placing the report
  logic [AGE_W-1:0] distance;
  logic found;
  logic [$clog2(HIST_LEN)-1:0] frame;
  logic intra_after;
  logic [WIDE_W-1:0] first_row;

  assign distance = desc_i.frame_num - report_q.frame;

  always_comb begin
    found = 1'b0;
    frame = '0;
    for (int e = 0; e < HIST_LEN; e++) begin
      if (!found && valid_q[e] && age_q[e] != AGE_W'(AGE_LIMIT) && age_q[e] == distance) begin
        found = 1'b1;
        frame = $clog2(HIST_LEN)'(e);
      end
    end
    intra_after = 1'b0;
    for (int e = 0; e < HIST_LEN; e++) begin
      if (e < int'(frame) && intra_q[e]) begin
        intra_after = 1'b1;
      end
    end
    first_row = '0;
    for (int e = 0; e < HIST_LEN; e++) begin
      if (e == int'(frame)) begin
        first_row = WIDE_W'(report_q.slice) * WIDE_W'(slice_rows_q[e]);
      end
    end
  end

  // widening through the entries from k - 1 down to 0, on rows of the frame only
  logic [MCU_W-1:0] top;
  logic [MCU_W-1:0] bottom;
  logic [MCU_W-1:0] spread;
  logic [MCU_W-1:0] last_row;
  logic [MCU_W-1:0] slice;
  logic [MCU_W-1:0] slice_end;
  logic [MCU_W-1:0] rows_a_first;
  logic [MCU_W-1:0] rows_a_last;
  logic in_frame;

  always_comb begin
    top = MCU_W'(first_row);
    bottom = top;
    in_frame = 1'b0;
    last_row = '0;
    slice = '0;
    spread = '0;
    slice_end = '0;
    for (int e = 0; e < HIST_LEN; e++) begin
      if (e == int'(frame)) begin
        in_frame = first_row < WIDE_W'(rows_q[e]);
        last_row = rows_q[e] - 1'b1;
        slice = slice_rows_q[e];
        bottom = top + slice - 1'b1 > last_row ? last_row : top + slice - 1'b1;
      end
    end
    rows_a_first = top;
    rows_a_last  = bottom;
    for (int e = HIST_LEN - 2; e >= 0; e--) begin
      if (e < int'(frame)) begin
        spread = range_q[e];
        last_row = rows_q[e] - 1'b1;
        slice = slice_rows_q[e];
        top = top < spread ? '0 : top - spread;
        bottom = bottom + spread > last_row ? last_row : bottom + spread;
        slice_end = slice * (bottom / slice + 1'b1) - 1'b1;
        bottom = slice_end > last_row ? last_row : slice_end;
      end
      if (e == 1) begin
        rows_a_first = top;
        rows_a_last  = bottom;
      end
    end
  end

  // outcome of a slice report
  logic placed;
  logic expect_clear;
  logic expect_mark;
  logic clear_equal;
  logic mark_equal;

  assign placed = outstanding_q && !report_q.header && valid_q[0] && distance < AGE_W'(AGE_LIMIT) &&
      found && in_frame;
  assign expect_clear = placed && frame != '0 && !intra_after;
  assign expect_mark = placed && (frame == '0 || !intra_after);
  assign clear_equal = clear_i.first == rows_a_first && clear_i.last == rows_a_last;
  assign mark_equal = mark_i.first == top && mark_i.last == bottom;

  // rows A and B exactly as the widening gives them, once per report
  `JV_CHECK(clear_rows_a, !clear_i.valid || (expect_clear && !cleared_q && clear_equal))
  `JV_CHECK(mark_rows_a, !mark_i.valid || (expect_mark && !marked_q && mark_equal))
  `JV_CHECK(clear_done_a, !done || cleared_q == expect_clear)
  `JV_CHECK(mark_done_a, !done || marked_q == expect_mark)

endmodule

`undef JV_CHECK

bind jv_md_loss jv_md_loss_check #(
    .ROWS(ROWS)
) u_loss_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .desc_i          (desc_i),
    .frame_begin_i   (frame_begin_i),
    .verdict_valid_i (verdict_valid_i),
    .verdict_reject_i(verdict_reject_i),
    .accept_intra_i  (accept_intra_i),
    .loss_valid_i    (loss_valid_i),
    .loss_ready_i    (loss_ready_o),
    .loss_i          (loss_i),
    .pending_i       (pending_o),
    .clear_i         (clear_o),
    .mark_i          (mark_o)
);

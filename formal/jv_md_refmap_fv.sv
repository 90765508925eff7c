`include "jv_fv.svh"

module jv_md_refmap_fv
  import jv_pkg::*;
#(
    parameter  int unsigned ROWS  = MAX_MB_ROWS,
    localparam int unsigned MARKS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 begin_i,
    input logic     [MCU_W-1:0] rows_i,
    input jv_rows_t [MARKS-1:0] mark_i,
    input jv_rows_t             clear_i,
    input logic                 clear_all_i,

    input logic                    chk_valid_i,
    input logic        [MCU_W-1:0] chk_y_i,
    input logic signed [ MV_W-1:0] chk_mv_y_i
);

  // the answers are checked by jv_md_refmap_check, bound into the map
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_valid;
  logic skip_ok;
  logic inter_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_md_refmap #(
      .ROWS(ROWS)
  ) u_dut (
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
      .chk_valid_o   (result_valid),
      .chk_skip_ok_o (skip_ok),
      .chk_inter_ok_o(inter_ok)
  );

  // requests in flight, during which the frame size stays put
  logic [1:0] flight_q;
  logic [MCU_W-1:0] rows_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[0], chk_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    rows_last_q <= rows_i;
  end

  logic marks_legal;

  always_comb begin
    marks_legal = 1'b1;
    for (int s = 0; s < MARKS; s++) begin
      if (mark_i[s].valid) begin
        marks_legal = marks_legal && mark_i[s].first <= mark_i[s].last &&
            mark_i[s].last < MCU_W'(ROWS);
      end
    end
  end

  // legal environment
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

  // frames of up to ROWS rows, requests inside the frame with any vector
  `JV_FV_ASSUME(rows_m, rows_i != '0 && rows_i <= MCU_W'(ROWS))
  `JV_FV_ASSUME(request_m, !chk_valid_i || chk_y_i < rows_i)
  `JV_FV_ASSUME(rows_held_m, flight_q == '0 || rows_i == rows_last_q)

  // each source marks a range of map rows, and a loss report clears rows only between begins
  `JV_FV_ASSUME(marks_m, marks_legal)
  `JV_FV_ASSUME(clear_m,
                !clear_i.valid || (clear_i.first <= clear_i.last && clear_i.last < MCU_W'(ROWS)))
  `JV_FV_ASSUME(clear_begin_m, !begin_i || (!clear_i.valid && !clear_all_i))


  // the map and the pending rows follow the marks and the starts, kept for the induction
  `JV_FV_ASSERT(map_rule_a, u_dut.map_q == u_dut.u_refmap_check.valid_q)
  `JV_FV_ASSERT(pending_rule_a, u_dut.pending_q == u_dut.u_refmap_check.pending_q)

  // reachable cases
  `JV_FV_COVER(inter_ok_c, result_valid && inter_ok && !skip_ok)
  `JV_FV_COVER(skip_ok_c, result_valid && skip_ok && !inter_ok)
  `JV_FV_COVER(edge_top_c, chk_valid_i && chk_mv_y_i < -16'sd64 && chk_y_i == '0)
  `JV_FV_COVER(edge_bottom_c, chk_valid_i && chk_mv_y_i > 16'sd64 && chk_y_i == rows_i - 1'b1)
  `JV_FV_COVER(begin_mark_c,
               begin_i && mark_i[0].valid && mark_i[1].valid && mark_i[2].valid && mark_i[3].valid)
  `JV_FV_COVER(clear_c, clear_i.valid && !begin_i && u_dut.map_q != '0)
  `JV_FV_COVER(clear_all_c, clear_all_i && !begin_i && u_dut.map_q != '0 && u_dut.pending_q != '0)

endmodule

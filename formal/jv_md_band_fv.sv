`include "jv_fv.svh"

module jv_md_band_fv
  import jv_pkg::*;
#(
    parameter int unsigned COLS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 begin_i,
    input logic                 intra_i,
    input logic [REFRESH_W-1:0] width_i,
    input logic [    MCU_W-1:0] cols_i,

    input logic                    chk_valid_i,
    input logic        [MCU_W-1:0] chk_x_i,
    input logic signed [ MV_W-1:0] chk_mv_x_i,
    input logic        [MCU_W-1:0] left_x_i
);

  // the answers are checked by jv_md_band_check, bound into the band
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_valid;
  logic skip_ok;
  logic inter_ok;
  logic left_ok;
  logic [COLS-1:0] left_map;
  jv_band_t band;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_md_band #(
      .COLS(COLS)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .begin_i       (begin_i),
      .intra_i       (intra_i),
      .width_i       (width_i),
      .cols_i        (cols_i),
      .chk_valid_i   (chk_valid_i),
      .chk_x_i       (chk_x_i),
      .chk_mv_x_i    (chk_mv_x_i),
      .chk_valid_o   (result_valid),
      .chk_skip_ok_o (skip_ok),
      .chk_inter_ok_o(inter_ok),
      .left_x_i      (left_x_i),
      .left_ok_o     (left_ok),
      .left_map_o    (left_map),
      .band_o        (band)
  );

  // a request in flight, and whether a frame has been accepted
  logic flight_q;
  logic begun_q;
  logic [MCU_W-1:0] cols_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= 1'b0;
      begun_q  <= 1'b0;
    end else begin
      flight_q <= chk_valid_i;
      begun_q  <= begun_q || begin_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cols_last_q <= cols_i;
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

  // frames of up to COLS columns, the size changing only with an intra frame
  `JV_FV_ASSUME(cols_m, cols_i != '0 && cols_i <= MCU_W'(COLS))
  `JV_FV_ASSUME(cols_held_m, !begun_q || (begin_i && intra_i) || cols_i == cols_last_q)

  // requests inside the frame once it has begun, none across a begin
  `JV_FV_ASSUME(request_m, !chk_valid_i || (chk_x_i < cols_i && (begun_q || begin_i)))
  `JV_FV_ASSUME(request_begin_m, !begin_i || !flight_q)
  `JV_FV_ASSUME(left_m, left_x_i < cols_i)

  // the records of the frame, kept for the induction
  logic [COLS-1:0][SEQ_W-1:0] cur;
  logic records_equal;

  always_comb begin
    records_equal = 1'b1;
    for (int x = 0; x < COLS; x++) begin
      cur[x] = u_dut.fresh_q[x] ? u_dut.band_q.seq : u_dut.ref_q[x];
      records_equal = records_equal && cur[x] == u_dut.u_band_check.cur_q[x] &&
          u_dut.ref_q[x] == u_dut.u_band_check.ref_q[x];
    end
  end

  `JV_FV_ASSERT(records_a, records_equal)
  `JV_FV_ASSERT(begun_a, begun_q == u_dut.u_band_check.begun_q)
  `JV_FV_ASSERT(cols_a, !begun_q || cols_last_q == u_dut.u_band_check.cols_q)
  `JV_FV_ASSERT(restart_a, u_dut.restart_q == u_dut.u_band_check.restart_q)
  `JV_FV_ASSERT(rule_off_a, !begun_q || u_dut.rule_off_q == (u_dut.u_band_check.width_q == '0))
  `JV_FV_ASSERT(next_a,
                u_dut.next_q == u_dut.u_band_check.first_q + MCU_W'(u_dut.u_band_check.width_q))

  // records lag the sequence number by at most one sweep of the band before the current one
  logic [COLS-1:0][SEQ_W-1:0] lag;
  logic [COLS-1:0][SEQ_W-1:0] ref_lag;
  logic lag_bounded;
  logic [MCU_W:0] band_end;

  assign band_end = {1'b0, u_dut.u_band_check.first_q} + (MCU_W + 1)'(u_dut.u_band_check.width_q);

  always_comb begin
    lag_bounded = (u_dut.u_band_check.first_q < u_dut.u_band_check.cols_q &&
        (u_dut.u_band_check.width_q != '0 || u_dut.u_band_check.restart_q)) ||
        !u_dut.u_band_check.begun_q;
    for (int x = 0; x < COLS; x++) begin
      lag[x] = u_dut.u_band_check.seq_q - u_dut.u_band_check.cur_q[x];
      ref_lag[x] = u_dut.u_band_check.seq_q - u_dut.u_band_check.ref_q[x];
      if (u_dut.u_band_check.restart_q) begin
        lag_bounded = lag_bounded && lag[x] == '0;
      end else if (MCU_W'(x) < u_dut.u_band_check.cols_q) begin
        if ((MCU_W + 1)'(x) < band_end) begin
          lag_bounded = lag_bounded && MCU_W'(lag[x]) <= u_dut.u_band_check.first_q;
        end else begin
          lag_bounded = lag_bounded &&
              MCU_W'(lag[x]) <= u_dut.u_band_check.first_q + u_dut.u_band_check.cols_q;
        end
        lag_bounded = lag_bounded && ref_lag[x] <= SEQ_W'(2 * COLS) &&
            (u_dut.u_band_check.cur_q[x] == u_dut.u_band_check.ref_q[x] || lag[x] == '0);
      end
    end
  end

  `JV_FV_ASSERT(lag_a, lag_bounded)
  `JV_FV_ASSERT(
      idle_a,
      begun_q || (u_dut.u_band_check.seq_q == '0 && u_dut.u_band_check.cur_q == '0 && u_dut.u_band_check.ref_q == '0 && u_dut.u_band_check.restart_q && u_dut.u_band_check.first_q == '0 && u_dut.u_band_check.width_q == '0 && u_dut.left_q == ~COLS'(1) && u_dut.fresh_q == '0))

  // reachable cases
  `JV_FV_COVER(skip_refused_c, result_valid && !skip_ok && !inter_ok)
  `JV_FV_COVER(rule_pass_c,
               result_valid && skip_ok && inter_ok && u_dut.fresh_q != '0 && !u_dut.rule_off_q)
  `JV_FV_COVER(inter_refused_c, result_valid && skip_ok && !inter_ok)
  `JV_FV_COVER(edge_left_c, chk_valid_i && chk_mv_x_i < -16'sd64 && chk_x_i == '0)
  `JV_FV_COVER(edge_right_c, chk_valid_i && chk_mv_x_i > 16'sd64 && chk_x_i == cols_i - 1'b1)
  `JV_FV_COVER(left_refused_c, begun_q && !begin_i && left_x_i != '0 && !left_ok)
  `JV_FV_COVER(band_wrap_c, begin_i && band.band && band.first != '0 && width_i != '0 && !intra_i)

endmodule

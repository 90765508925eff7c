`include "jv_fv.svh"

module jv_md_loss_fv
  import jv_pkg::*;
#(
    parameter  int unsigned ROWS  = 6,
    localparam int unsigned ROW_W = $clog2(ROWS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input jv_desc_t desc_i,
    input logic     frame_begin_i,
    input logic     verdict_valid_i,
    input logic     verdict_reject_i,
    input logic     accept_intra_i,
    input logic     loss_valid_i,
    input jv_loss_t loss_i
);

  // the rows are checked by jv_md_loss_check, bound into the unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic     loss_ready;
  jv_rows_t clear;
  logic     clear_all;
  jv_rows_t mark;
  logic     intra;
  logic     lost_hdr;
  logic     resend;
  logic     loss_err;
  logic     loss_intra;
  logic     busy;
  logic     pending;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_md_loss #(
      .ROWS(ROWS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_i          (desc_i),
      .frame_begin_i   (frame_begin_i),
      .verdict_valid_i (verdict_valid_i),
      .verdict_reject_i(verdict_reject_i),
      .accept_intra_i  (accept_intra_i),
      .loss_valid_i    (loss_valid_i),
      .loss_ready_o    (loss_ready),
      .loss_i          (loss_i),
      .clear_o         (clear),
      .clear_all_o     (clear_all),
      .mark_o          (mark),
      .intra_o         (intra),
      .lost_hdr_o      (lost_hdr),
      .resend_o        (resend),
      .ev_loss_err_o   (loss_err),
      .ev_loss_intra_o (loss_intra),
      .busy_o          (busy),
      .pending_o       (pending)
  );

  // frame window, busy history and the last descriptor
  logic open_q;
  logic linked_q;
  logic [1:0] busy_q;
  jv_desc_t desc_q;
  logic [MCU_W-1:0] link_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      linked_q <= 1'b0;
      busy_q   <= '0;
    end else begin
      busy_q <= {busy_q[0], busy};
      if (frame_begin_i) begin
        open_q <= 1'b1;
      end else if (verdict_valid_i) begin
        open_q <= 1'b0;
      end
      if (u_dut.u_loss_check.link_accept) begin
        linked_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    desc_q <= desc_i;
    if (u_dut.u_loss_check.link_accept) begin
      link_rows_q <= desc_i.mcu_rows;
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

  // one frame at a time, started only while the unit has been idle, its descriptor taken at the start
  `JV_FV_ASSUME(begin_m, !frame_begin_i || (!open_q && busy_q[1] == 1'b0))
  `JV_FV_ASSUME(verdict_m, !verdict_valid_i || (open_q && !frame_begin_i))
  `JV_FV_ASSUME(desc_held_m, frame_begin_i || desc_i == desc_q)
  `JV_FV_ASSUME(frame_num_m, !frame_begin_i || desc_i.frame_num == desc_q.frame_num + 1'b1)

  // frames of up to ROWS rows, the size changing only at an intra frame
  `JV_FV_ASSUME(rows_m, desc_i.mcu_rows != '0 && desc_i.mcu_rows <= MCU_W'(ROWS))
  `JV_FV_ASSUME(slice_rows_m, desc_i.rows_per_slice != '0)

  // the unit keeps the range in a row-sized field, so below 16 rows a range of 2^ROW_W rows and
  // more would wrap; every range from ROWS - 1 rows up widens alike, and the largest that fits
  // is at least that
  `JV_FV_ASSUME(
      range_m, (MCU_W'(desc_i.vrange) + MCU_W'(MB_SIZE - 1)) / MCU_W'(MB_SIZE) < MCU_W'(2 ** ROW_W))
  `JV_FV_ASSUME(
      size_m,
      !u_dut.u_loss_check.link_accept || accept_intra_i || !linked_q || desc_i.mcu_rows == link_rows_q)

  // one report at a time, offered only while the queue takes it
  `JV_FV_ASSUME(report_m, !loss_valid_i || (loss_ready && !u_dut.u_loss_check.outstanding_q))

  // reachable cases
  `JV_FV_COVER(widen_c, clear.valid && u_dut.u_loss_check.frame == 3'd4)
  `JV_FV_COVER(widen_grow_c, clear.valid && mark.valid && mark.last > clear.last)
  `JV_FV_COVER(current_c, mark.valid && !clear.valid)

endmodule

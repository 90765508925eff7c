`include "jv_assert.svh"

module jv_md_slice
  import jv_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared descriptor also carries fields for other units
    input  jv_desc_t                       desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           frame_begin_i,
    input  logic                           verdict_valid_i,
    input  logic                           verdict_reject_i,
    input  logic                           job_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the record slot belongs to the candidate phase
    input  jv_job_t                        job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           mb_take_i,
    input  logic                           path_idle_i,
    output logic                           drop_ready_o,
    output logic                           drop_busy_o,
    input  logic                           huff_dflt_i,
    output logic                           slice_dflt_o,
    output logic         [      MCU_W-1:0] slice_row_o,
    output logic                           check_done_o,
    output logic                           skip_ok_o,
    output logic                           inter_ok_o,
    input  jv_rows_t                       recw_lost_i,
    input  jv_rows_t                       pk_lost_i,
    input  logic                           accept_intra_i,
    input  logic                           loss_valid_i,
    output logic                           loss_ready_o,
    input  jv_loss_t                       loss_i,
    output logic                           loss_busy_o,
    output logic                           loss_pending_o,
    output logic                           loss_intra_o,
    output logic                           lost_hdr_o,
    output logic                           resend_o,
    output jv_band_t                       band_o,
    output logic         [MAX_MB_COLS-1:0] left_map_o,
    output logic                           ev_loss_err_o,
    output logic                           ev_loss_intra_o,
    input  logic         [      MCU_W-1:0] left_x_i,
    output logic                           left_ok_o,
    output logic                           commit_valid_o,
    input  logic                           commit_ready_i,
    output jv_mcu_info_t                   commit_o,
    output logic                           slice_end_o,
    output logic                           slice_coded_o,
    output logic                           idle_o
);

  localparam int unsigned MARKS = 4;
  localparam int unsigned MARK_RECW = 0;
  localparam int unsigned MARK_PACK = 1;
  localparam int unsigned MARK_DROP = 2;
  localparam int unsigned MARK_LOSS = 3;

  logic map_begin;
  logic drop_take;
  logic take;
  logic commit;

  assign map_begin = verdict_valid_i && !verdict_reject_i && desc_i.mode == MODE_LINK;
  assign drop_take = job_valid_i && job_i.kind == JOB_DROP && drop_ready_o;
  assign take = drop_take || (mb_take_i && job_i.kind != JOB_ABORT);
  assign commit = commit_valid_o && commit_ready_i;

  // loss reports
  jv_rows_t loss_clear;
  logic loss_clear_all;
  jv_rows_t loss_mark;
  logic lost_hdr;

  jv_md_loss u_loss (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_i          (desc_i),
      .frame_begin_i   (frame_begin_i),
      .verdict_valid_i (verdict_valid_i),
      .verdict_reject_i(verdict_reject_i),
      .accept_intra_i  (accept_intra_i),
      .loss_valid_i    (loss_valid_i),
      .loss_ready_o    (loss_ready_o),
      .loss_i          (loss_i),
      .clear_o         (loss_clear),
      .clear_all_o     (loss_clear_all),
      .mark_o          (loss_mark),
      .intra_o         (loss_intra_o),
      .lost_hdr_o      (lost_hdr),
      .resend_o        (resend_o),
      .ev_loss_err_o   (ev_loss_err_o),
      .ev_loss_intra_o (ev_loss_intra_o),
      .busy_o          (loss_busy_o),
      .pending_o       (loss_pending_o)
  );

  assign lost_hdr_o = lost_hdr;

  // slice of the latest job, its first row and set
  logic slice_dflt_q;
  logic [MCU_W-1:0] slice_row_q;
  logic slice_coded_q;
  logic [MCU_W-1:0] first_row;
  logic job_dflt;

  assign first_row = job_i.first_in_slice ? job_i.mcu_y : slice_row_q;
  assign job_dflt  = job_i.first_in_slice ? huff_dflt_i || lost_hdr : slice_dflt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_dflt_q  <= 1'b0;
      slice_row_q   <= '0;
      slice_coded_q <= 1'b0;
    end else if (take) begin
      slice_dflt_q <= job_dflt;
      slice_row_q  <= first_row;
      if (job_i.first_in_slice) begin
        slice_coded_q <= !drop_take;
      end else if (!drop_take) begin
        slice_coded_q <= 1'b1;
      end
    end
  end

  assign slice_dflt_o = slice_dflt_q;
  assign slice_row_o  = slice_row_q;

  // dropped mb commits, one per cycle while the sink takes them
  logic commit_valid_q;
  jv_mcu_info_t commit_q;
  logic end_q;
  logic coded_q;

  assign drop_ready_o = path_idle_i && (!commit_valid_q || commit_ready_i);
  assign drop_busy_o  = commit_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      end_q <= 1'b0;
      coded_q <= 1'b0;
    end else begin
      end_q   <= commit && commit_q.last_in_slice;
      coded_q <= slice_coded_q;
      if (drop_take) begin
        commit_valid_q <= 1'b1;
      end else if (commit_ready_i) begin
        commit_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drop_take) begin
      commit_q <= '{
          kind: MCU_DROP,
          slot: 1'b0,
          mcu_y: job_i.mcu_y,
          dflt_set: job_dflt,
          first_in_slice: job_i.first_in_slice,
          first_in_row: job_i.mcu_x == '0,
          last_in_row: job_i.last_in_row,
          last_in_slice: job_i.last_in_slice,
          last_in_frame: job_i.last_in_frame,
          mb_type: MB_FALLBACK,
          mvd_x: '0,
          mvd_y: '0,
          modes: '{default: IM_DC}
      };
    end
  end

  assign commit_valid_o = commit_valid_q;
  assign commit_o = commit_q;
  assign slice_end_o = end_q;
  assign slice_coded_o = coded_q;

  // rows of a slice with dropped positions, marked as its last position passes
  jv_rows_t drop_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_mark_q <= '0;
    end else begin
      drop_mark_q.valid <= drop_take && job_i.last_in_slice;
      if (drop_take && job_i.last_in_slice) begin
        drop_mark_q.first <= first_row;
        drop_mark_q.last  <= job_i.mcu_y;
      end
    end
  end

  // reference map and the region check of each mb record
  jv_rows_t [MARKS-1:0] marks;
  logic check_request;
  logic check_valid;
  logic check_skip_ok;
  logic check_inter_ok;
  logic map_valid;
  logic map_skip_ok;
  logic map_inter_ok;
  logic band_valid;
  logic band_skip_ok;
  logic band_inter_ok;
  logic check_wait_q;
  logic skip_ok_q;
  logic inter_ok_q;

  always_comb begin
    marks = '0;
    marks[MARK_RECW] = recw_lost_i;
    marks[MARK_PACK] = pk_lost_i;
    marks[MARK_DROP] = drop_mark_q;
    marks[MARK_LOSS] = loss_mark;
  end

  assign check_request = mb_take_i && job_i.kind == JOB_MCU;

  jv_md_refmap u_refmap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .begin_i       (map_begin),
      .rows_i        (desc_i.mcu_rows),
      .mark_i        (marks),
      .clear_i       (loss_clear),
      .clear_all_i   (loss_clear_all),
      .chk_valid_i   (check_request),
      .chk_y_i       (job_i.mcu_y),
      .chk_mv_y_i    (job_i.mv_y),
      .chk_valid_o   (map_valid),
      .chk_skip_ok_o (map_skip_ok),
      .chk_inter_ok_o(map_inter_ok)
  );

  // refresh band, whose column rule is checked beside the rows
  jv_md_band u_band (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .begin_i       (map_begin),
      .intra_i       (accept_intra_i),
      .width_i       (desc_i.refresh_w),
      .cols_i        (desc_i.mcu_cols),
      .chk_valid_i   (check_request),
      .chk_x_i       (job_i.mcu_x),
      .chk_mv_x_i    (job_i.mv_x),
      .chk_valid_o   (band_valid),
      .chk_skip_ok_o (band_skip_ok),
      .chk_inter_ok_o(band_inter_ok),
      .left_x_i      (left_x_i),
      .left_ok_o     (left_ok_o),
      .left_map_o    (left_map_o),
      .band_o        (band_o)
  );

  assign check_valid = map_valid;
  assign check_skip_ok = map_skip_ok && band_skip_ok;
  assign check_inter_ok = map_inter_ok && band_inter_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_wait_q <= 1'b0;
      skip_ok_q <= 1'b0;
      inter_ok_q <= 1'b0;
    end else begin
      if (check_request) begin
        check_wait_q <= 1'b1;
      end else if (check_valid) begin
        check_wait_q <= 1'b0;
      end
      if (mb_take_i) begin
        skip_ok_q  <= 1'b0;
        inter_ok_q <= 1'b0;
      end else if (check_valid) begin
        skip_ok_q  <= check_skip_ok;
        inter_ok_q <= check_inter_ok;
      end
    end
  end

  assign check_done_o = !check_wait_q;
  assign skip_ok_o = skip_ok_q;
  assign inter_ok_o = inter_ok_q;
  assign idle_o = !commit_valid_q;

  // checks
`ifndef SYNTHESIS
  // once a slice has ended early, the rest of its positions are dropped
  logic slice_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_dropped_q <= 1'b0;
    end else if (drop_take) begin
      slice_dropped_q <= !job_i.last_in_slice;
    end else if (take && job_i.first_in_slice) begin
      slice_dropped_q <= 1'b0;
    end
  end

  // marks of a frame must be pending before the next frame starts
  logic starting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starting_q <= 1'b0;
    end else if (frame_begin_i) begin
      starting_q <= 1'b1;
    end else if (verdict_valid_i) begin
      starting_q <= 1'b0;
    end
  end

  for (genvar s = 0; s < MARKS; s++) begin : g_mark_check
    `JV_ASSERT_NEVER(mark_late_a, (frame_begin_i || starting_q) && marks[s].valid)
  end
`endif

  `JV_ASSERT_HS(commit_hs_a, commit_valid_o, commit_ready_i, commit_o)
  `JV_ASSERT_NEVER(take_both_a, drop_take && mb_take_i)
  `JV_ASSERT_NEVER(take_drop_busy_a, mb_take_i && commit_valid_q)
  `JV_ASSERT_NEVER(check_overlap_a, check_request && check_wait_q)
  `JV_ASSERT_NEVER(drop_busy_path_a, commit_valid_q && !path_idle_i)
  `JV_ASSERT_NEVER(coded_after_drop_a,
                   mb_take_i && job_i.kind != JOB_ABORT && !job_i.first_in_slice && slice_dropped_q)
  `JV_ASSERT_NEVER(begin_drop_a, frame_begin_i && commit_valid_q)
  `JV_ASSERT(check_align_a, map_valid == band_valid)
  `JV_ASSERT_NEVER(loss_begin_a,
                   map_begin && (loss_clear.valid || loss_clear_all || loss_mark.valid))

endmodule

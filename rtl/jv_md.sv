`include "jv_assert.svh"

module jv_md
  import jv_pkg::*;
  import jv_sym_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  jv_desc_t                                      desc_i,
    input  logic                                          frame_begin_i,
    input  logic                                          qt_min_ok_i,
    input  logic           [            1:0][    Q_W-1:0] qt_dc_i,
    output logic                                          verdict_valid_o,
    output logic                                          verdict_reject_o,
    input  logic                                          job_valid_i,
    output logic                                          job_ready_o,
    input  jv_job_t                                       job_i,
    input  logic                                          huff_dflt_i,
    input  logic                                          pk_abort_i,
    input  jv_rows_t                                      recw_lost_i,
    input  jv_rows_t                                      pk_lost_i,
    input  logic                                          loss_valid_i,
    output logic                                          loss_ready_o,
    input  jv_loss_t                                      loss_i,
    output logic                                          loss_busy_o,
    output logic                                          loss_pending_o,
    output logic                                          lost_hdr_o,
    output logic                                          resend_o,
    output jv_band_t                                      band_o,
    output logic           [MAX_MB_COLS-1:0]              left_map_o,
    output logic                                          ev_loss_err_o,
    output logic                                          ev_loss_intra_o,
    output logic                                          slot_rd_en_o,
    output logic                                          slot_rd_slot_o,
    output logic           [     BEAT_W-1:0]              slot_rd_beat_o,
    input  logic           [     REC_DW-1:0]              slot_rd_data_i,
    output logic                                          slot_free_o,
    output logic                                          slot_free_id_o,
    output logic                                          xfm_in_valid_o,
    output logic           [            7:0][RESID_W-1:0] xfm_in_row_o,
    output jv_xfm_tag_t                                   xfm_in_tag_o,
    input  logic                                          xfm_out_valid_i,
    input  logic           [            7:0][ COEF_W-1:0] xfm_out_col_i,
    input  logic           [            2:0]              xfm_out_u_i,
    input  jv_xfm_tag_t                                   xfm_out_tag_i,
    input  logic                                          xfm_inv_valid_i,
    input  logic           [            7:0][  INV_W-1:0] xfm_inv_row_i,
    input  logic           [            2:0]              xfm_inv_y_i,
    input  jv_xfm_tag_t                                   xfm_inv_tag_i,
    output logic           [  LEN_LANES-1:0]              len_rd_valid_o,
    output logic           [  LEN_LANES-1:0]              len_rd_dflt_o,
    output jv_table_e      [  LEN_LANES-1:0]              len_rd_table_o,
    output logic           [  LEN_LANES-1:0][  SYM_W-1:0] len_rd_symbol_o,
    input  logic           [  LEN_LANES-1:0][ CLEN_W-1:0] len_rd_len_i,
    input  logic                                          pk_mcu_done_i,
    input  logic           [   BUDGET_W-1:0]              pk_data_bits_i,
    output logic                                          cs_wr_en_o,
    output logic                                          cs_wr_slot_o,
    output logic           [      BLK_W-1:0]              cs_wr_block_o,
    output logic           [            2:0]              cs_wr_u_o,
    output logic           [            7:0][ COEF_W-1:0] cs_wr_col_o,
    input  logic           [            1:0]              cs_free_i,
    output logic                                          cs_commit_valid_o,
    input  logic                                          cs_commit_ready_i,
    output jv_mcu_info_t                                  cs_commit_o,
    output logic                                          intra_mb_valid_o,
    input  logic                                          intra_mb_ready_i,
    output logic           [      MCU_W-1:0]              intra_mb_x_o,
    output logic           [      MCU_W-1:0]              intra_mb_y_o,
    output logic                                          intra_mb_top_o,
    output logic                                          intra_mb_left_o,
    output logic                                          intra_src_valid_o,
    output logic           [PART_BEAT_W-1:0]              intra_src_beat_o,
    output logic           [     REC_DW-1:0]              intra_src_data_o,
    input  logic                                          intra_res_valid_i,
    output logic                                          intra_res_ready_o,
    input  logic           [            7:0][RESID_W-1:0] intra_res_row_i,
    input  jv_xfm_tag_t                                   intra_res_tag_i,
    input  logic                                          intra_mode_valid_i,
    input  logic           [            1:0]              intra_mode_block_i,
    input  jv_intra_mode_e                                intra_mode_i,
    input  logic                                          intra_rec_valid_i,
    input  logic           [            7:0][  PIX_W-1:0] intra_rec_row_i,
    input  logic           [            2:0]              intra_rec_y_i,
    input  logic           [      BLK_W-1:0]              intra_rec_block_i,
    input  logic                                          intra_done_i,
    output logic                                          intra_cm_valid_o,
    output logic           [PART_BEAT_W-1:0]              intra_cm_beat_o,
    output logic           [     REC_DW-1:0]              intra_cm_data_o,
    output logic                                          rs_wr_en_o,
    output logic                                          rs_wr_slot_o,
    output logic           [PART_BEAT_W-1:0]              rs_wr_beat_o,
    output logic           [     REC_DW-1:0]              rs_wr_data_o,
    input  logic           [            1:0]              rs_free_i,
    output logic                                          rs_commit_valid_o,
    input  logic                                          rs_commit_ready_i,
    output jv_recon_info_t                                rs_commit_o,
    output logic                                          md_idle_o,
    output logic                                          slice_bits_valid_o,
    output logic           [   RESULT_W-1:0]              slice_bits_o,
    output logic                                          fb_bound_valid_o,
    output logic           [   RESULT_W-1:0]              fb_bound_o,
    output logic                                          ev_reject_o,
    output logic                                          ev_fallback_o,
    output logic                                          ref_buf_o,
    output logic                                          intra_req_o
);

  // count buffer entries, enough to keep the counter busy behind a 20-cycle transform
  localparam int unsigned COUNT_DEPTH = 4;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned JOB_W = $bits(jv_job_t);

  // the shadowed mode steers jobs to the jpeg path or the link path
  logic link;

  assign link = desc_i.mode == MODE_LINK;

  // slot claim, every jpeg job takes the next coefficient slot in turn, a link mb at its write-out
  logic [1:0] owned_q;
  logic claim_slot_q;
  logic frame_ok;
  logic feed_busy;
  logic jpeg_ready;
  logic take;
  logic queue_ready;
  logic rx_ready;
  logic jpeg_commit_valid;
  jv_mcu_info_t jpeg_commit;
  logic commit;
  logic link_ready;
  logic link_claim;
  logic link_idle;

  assign jpeg_ready = !link && frame_ok && !feed_busy && queue_ready && rx_ready &&
      cs_free_i[claim_slot_q] && !owned_q[claim_slot_q];
  assign job_ready_o = jpeg_ready || (link && frame_ok && link_ready);
  assign take = job_valid_i && jpeg_ready;
  assign commit = jpeg_commit_valid && cs_commit_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      claim_slot_q <= 1'b0;
    end else begin
      if (take || link_claim) begin
        claim_slot_q <= !claim_slot_q;
      end
      if (take) begin
        owned_q[claim_slot_q] <= 1'b1;
      end
      if (commit) begin
        owned_q[jpeg_commit.slot] <= 1'b0;
      end
    end
  end

  assign md_idle_o = owned_q == '0 && link_idle;

  // record read and transform input
  logic block_done;
  logic jpeg_rd_en;
  logic jpeg_rd_slot;
  logic [BEAT_W-1:0] jpeg_rd_beat;
  logic jpeg_free;
  logic jpeg_free_id;
  logic jpeg_in_valid;
  logic [7:0][RESID_W-1:0] jpeg_in_row;
  jv_xfm_tag_t jpeg_in_tag;

  jv_md_feed #(
      .CREDITS(COUNT_DEPTH)
  ) u_feed (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chroma_i      (desc_i.chroma),
      .start_i       (take && job_i.kind == JOB_MCU),
      .start_slot_i  (job_i.slot),
      .busy_o        (feed_busy),
      .slot_rd_en_o  (jpeg_rd_en),
      .slot_rd_slot_o(jpeg_rd_slot),
      .slot_rd_beat_o(jpeg_rd_beat),
      .slot_rd_data_i(slot_rd_data_i),
      .slot_free_o   (jpeg_free),
      .slot_free_id_o(jpeg_free_id),
      .xfm_in_valid_o(jpeg_in_valid),
      .xfm_in_row_o  (jpeg_in_row),
      .xfm_in_tag_o  (jpeg_in_tag),
      .block_done_i  (block_done)
  );

  // coefficient slot of each mcu in the transform
  logic rx_slot_valid;
  logic rx_slot;
  logic rx_done;
  logic [1:0] rx_count;
  logic jpeg_col;

  assign jpeg_col = xfm_out_valid_i && xfm_out_tag_i.cand == CAND_JPEG;

  jv_fifo #(
      .WIDTH(1),
      .DEPTH(QUEUE_DEPTH)
  ) u_rx_slots (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take && job_i.kind == JOB_MCU),
      .in_ready_o (rx_ready),
      .in_data_i  (claim_slot_q),
      .out_valid_o(rx_slot_valid),
      .out_ready_i(rx_done),
      .out_data_o (rx_slot),
      .count_o    (rx_count)
  );

  // jobs in claim order
  logic head_valid;
  jv_job_t head_job;
  logic head_pop;
  logic [JOB_W-1:0] head_bits;
  logic [1:0] queue_count;

  jv_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take),
      .in_ready_o (queue_ready),
      .in_data_i  (job_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head_bits),
      .count_o    (queue_count)
  );

  assign head_job = jv_job_t'(head_bits);

  // bit count
  logic jpeg_wr_en;
  logic jpeg_wr_slot;
  logic [BLK_W-1:0] jpeg_wr_block;
  logic [2:0] jpeg_wr_u;
  logic [7:0][COEF_W-1:0] jpeg_wr_col;
  logic [LEN_LANES-1:0] count_rd_valid;
  jv_table_e [LEN_LANES-1:0] count_rd_table;
  logic [LEN_LANES-1:0][SYM_W-1:0] count_rd_symbol;
  logic [1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len;
  logic [1:0][CLEN_W-1:0] eob_len;
  logic [1:0][CLEN_W-1:0] zrl_len;
  logic [MCU_BITS_W-1:0] fill_bits;
  logic result_valid;
  logic result_ready;
  jv_job_t result_job;
  logic [MCU_BITS_W-1:0] result_coded;
  logic [MCU_BITS_W-1:0] result_fallback;
  logic count_busy;

  jv_md_count #(
      .DEPTH(COUNT_DEPTH)
  ) u_count (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chroma_i       (desc_i.chroma),
      .xfm_out_valid_i(jpeg_col),
      .xfm_out_col_i  (xfm_out_col_i),
      .xfm_out_u_i    (xfm_out_u_i),
      .xfm_out_tag_i  (xfm_out_tag_i),
      .rx_slot_valid_i(rx_slot_valid),
      .rx_slot_i      (rx_slot),
      .rx_done_o      (rx_done),
      .cs_wr_en_o     (jpeg_wr_en),
      .cs_wr_slot_o   (jpeg_wr_slot),
      .cs_wr_block_o  (jpeg_wr_block),
      .cs_wr_u_o      (jpeg_wr_u),
      .cs_wr_col_o    (jpeg_wr_col),
      .job_valid_i    (head_valid),
      .job_i          (head_job),
      .job_pop_o      (head_pop),
      .len_rd_valid_o (count_rd_valid),
      .len_rd_table_o (count_rd_table),
      .len_rd_symbol_o(count_rd_symbol),
      .len_rd_len_i   (len_rd_len_i),
      .dc_len_i       (dc_len),
      .eob_len_i      (eob_len),
      .zrl_len_i      (zrl_len),
      .fill_bits_i    (fill_bits),
      .res_valid_o    (result_valid),
      .res_ready_i    (result_ready),
      .res_job_o      (result_job),
      .res_coded_o    (result_coded),
      .res_fallback_o (result_fallback),
      .block_done_o   (block_done),
      .busy_o         (count_busy)
  );

  // frame-start check and rate guard
  logic lanes_active;
  logic [LEN_LANES-1:0] check_rd_valid;
  logic [LEN_LANES-1:0] check_rd_dflt;
  jv_table_e [LEN_LANES-1:0] check_rd_table;
  logic [LEN_LANES-1:0][SYM_W-1:0] check_rd_symbol;
  logic guard_busy;
  logic [BUDGET_W-1:0] fb_current;
  logic [BUDGET_W-1:0] fb_default;
  logic jpeg_slice_valid;
  logic [RESULT_W-1:0] jpeg_slice_bits;
  logic jpeg_fallback;

  // the packer reports link mbs as well, which the jpeg guard must not count
  logic jpeg_report;

  assign jpeg_report = pk_mcu_done_i && !link;

  jv_md_guard u_guard (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .frame_begin_i     (frame_begin_i),
      .qt_min_ok_i       (qt_min_ok_i),
      .verdict_valid_o   (verdict_valid_o),
      .verdict_reject_o  (verdict_reject_o),
      .frame_ok_o        (frame_ok),
      .fb_bound_valid_o  (fb_bound_valid_o),
      .fb_bound_o        (fb_bound_o),
      .lanes_active_o    (lanes_active),
      .len_rd_valid_o    (check_rd_valid),
      .len_rd_dflt_o     (check_rd_dflt),
      .len_rd_table_o    (check_rd_table),
      .len_rd_symbol_o   (check_rd_symbol),
      .len_rd_len_i      (len_rd_len_i),
      .dc_len_o          (dc_len),
      .eob_len_o         (eob_len),
      .zrl_len_o         (zrl_len),
      .fill_bits_o       (fill_bits),
      .fb_current_o      (fb_current),
      .fb_default_o      (fb_default),
      .res_valid_i       (result_valid),
      .res_ready_o       (result_ready),
      .res_job_i         (result_job),
      .res_coded_i       (result_coded),
      .res_fallback_i    (result_fallback),
      .pk_mcu_done_i     (jpeg_report),
      .pk_data_bits_i    (pk_data_bits_i),
      .cs_commit_valid_o (jpeg_commit_valid),
      .cs_commit_ready_i (cs_commit_ready_i),
      .slot_pass_i       (link_claim),
      .cs_commit_o       (jpeg_commit),
      .slice_bits_valid_o(jpeg_slice_valid),
      .slice_bits_o      (jpeg_slice_bits),
      .ev_reject_o       (ev_reject_o),
      .ev_fallback_o     (jpeg_fallback),
      .busy_o            (guard_busy)
  );

  // link mode
  logic link_rd_en;
  logic link_rd_slot;
  logic [BEAT_W-1:0] link_rd_beat;
  logic link_free;
  logic link_free_id;
  logic link_in_valid;
  logic [7:0][RESID_W-1:0] link_in_row;
  jv_xfm_tag_t link_in_tag;
  logic [LEN_LANES-1:0] link_rd_valid;
  logic [LEN_LANES-1:0] link_rd_dflt;
  jv_table_e [LEN_LANES-1:0] link_rd_table;
  logic [LEN_LANES-1:0][SYM_W-1:0] link_rd_symbol;
  logic link_wr_en;
  logic link_wr_slot;
  logic [BLK_W-1:0] link_wr_block;
  logic [2:0] link_wr_u;
  logic [7:0][COEF_W-1:0] link_wr_col;
  logic link_commit_valid;
  jv_mcu_info_t link_commit;
  logic link_slice_valid;
  logic [RESULT_W-1:0] link_slice_bits;
  logic link_fallback;

  jv_md_link #(
      .CREDITS(COUNT_DEPTH)
  ) u_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .frame_begin_i     (frame_begin_i),
      .verdict_valid_i   (verdict_valid_o),
      .verdict_reject_i  (verdict_reject_o),
      .job_valid_i       (job_valid_i && link && frame_ok),
      .job_ready_o       (link_ready),
      .job_i             (job_i),
      .huff_dflt_i       (huff_dflt_i),
      .pk_abort_i        (pk_abort_i),
      .recw_lost_i       (recw_lost_i),
      .pk_lost_i         (pk_lost_i),
      .loss_valid_i      (loss_valid_i),
      .loss_ready_o      (loss_ready_o),
      .loss_i            (loss_i),
      .loss_busy_o       (loss_busy_o),
      .loss_pending_o    (loss_pending_o),
      .lost_hdr_o        (lost_hdr_o),
      .resend_o          (resend_o),
      .band_o            (band_o),
      .left_map_o        (left_map_o),
      .ev_loss_err_o     (ev_loss_err_o),
      .ev_loss_intra_o   (ev_loss_intra_o),
      .slot_rd_en_o      (link_rd_en),
      .slot_rd_slot_o    (link_rd_slot),
      .slot_rd_beat_o    (link_rd_beat),
      .slot_rd_data_i    (slot_rd_data_i),
      .slot_free_o       (link_free),
      .slot_free_id_o    (link_free_id),
      .xfm_in_valid_o    (link_in_valid),
      .xfm_in_row_o      (link_in_row),
      .xfm_in_tag_o      (link_in_tag),
      .xfm_out_valid_i   (xfm_out_valid_i),
      .xfm_out_col_i     (xfm_out_col_i),
      .xfm_out_u_i       (xfm_out_u_i),
      .xfm_out_tag_i     (xfm_out_tag_i),
      .xfm_inv_valid_i   (xfm_inv_valid_i),
      .xfm_inv_row_i     (xfm_inv_row_i),
      .xfm_inv_y_i       (xfm_inv_y_i),
      .xfm_inv_tag_i     (xfm_inv_tag_i),
      .len_rd_valid_o    (link_rd_valid),
      .len_rd_dflt_o     (link_rd_dflt),
      .len_rd_table_o    (link_rd_table),
      .len_rd_symbol_o   (link_rd_symbol),
      .len_rd_len_i      (len_rd_len_i),
      .dc_len_i          (dc_len),
      .eob_len_i         (eob_len),
      .zrl_len_i         (zrl_len),
      .qt_dc_i           (qt_dc_i),
      .fb_current_i      (fb_current),
      .fb_default_i      (fb_default),
      .intra_mb_valid_o  (intra_mb_valid_o),
      .intra_mb_ready_i  (intra_mb_ready_i),
      .intra_mb_x_o      (intra_mb_x_o),
      .intra_mb_y_o      (intra_mb_y_o),
      .intra_mb_top_o    (intra_mb_top_o),
      .intra_mb_left_o   (intra_mb_left_o),
      .intra_src_valid_o (intra_src_valid_o),
      .intra_src_beat_o  (intra_src_beat_o),
      .intra_src_data_o  (intra_src_data_o),
      .intra_res_valid_i (intra_res_valid_i),
      .intra_res_ready_o (intra_res_ready_o),
      .intra_res_row_i   (intra_res_row_i),
      .intra_res_tag_i   (intra_res_tag_i),
      .intra_mode_valid_i(intra_mode_valid_i),
      .intra_mode_block_i(intra_mode_block_i),
      .intra_mode_i      (intra_mode_i),
      .intra_rec_valid_i (intra_rec_valid_i),
      .intra_rec_row_i   (intra_rec_row_i),
      .intra_rec_y_i     (intra_rec_y_i),
      .intra_rec_block_i (intra_rec_block_i),
      .intra_done_i      (intra_done_i),
      .intra_cm_valid_o  (intra_cm_valid_o),
      .intra_cm_beat_o   (intra_cm_beat_o),
      .intra_cm_data_o   (intra_cm_data_o),
      .cs_wr_en_o        (link_wr_en),
      .cs_wr_slot_o      (link_wr_slot),
      .cs_wr_block_o     (link_wr_block),
      .cs_wr_u_o         (link_wr_u),
      .cs_wr_col_o       (link_wr_col),
      .cs_free_i         (cs_free_i),
      .cs_slot_i         (claim_slot_q),
      .cs_claim_o        (link_claim),
      .cs_commit_valid_o (link_commit_valid),
      .cs_commit_ready_i (cs_commit_ready_i),
      .cs_commit_o       (link_commit),
      .rs_wr_en_o        (rs_wr_en_o),
      .rs_wr_slot_o      (rs_wr_slot_o),
      .rs_wr_beat_o      (rs_wr_beat_o),
      .rs_wr_data_o      (rs_wr_data_o),
      .rs_free_i         (rs_free_i),
      .rs_commit_valid_o (rs_commit_valid_o),
      .rs_commit_ready_i (rs_commit_ready_i),
      .rs_commit_o       (rs_commit_o),
      .slice_bits_valid_o(link_slice_valid),
      .slice_bits_o      (link_slice_bits),
      .ev_fallback_o     (link_fallback),
      .ref_buf_o         (ref_buf_o),
      .intra_req_o       (intra_req_o),
      .idle_o            (link_idle)
  );

  // shared ports, the two paths never run at once
  assign slot_rd_en_o = jpeg_rd_en || link_rd_en;
  assign slot_rd_slot_o = link_rd_en ? link_rd_slot : jpeg_rd_slot;
  assign slot_rd_beat_o = link_rd_en ? link_rd_beat : jpeg_rd_beat;
  assign slot_free_o = jpeg_free || link_free;
  assign slot_free_id_o = link_free ? link_free_id : jpeg_free_id;
  assign xfm_in_valid_o = jpeg_in_valid || link_in_valid;
  assign xfm_in_row_o = link_in_valid ? link_in_row : jpeg_in_row;
  assign xfm_in_tag_o = link_in_valid ? link_in_tag : jpeg_in_tag;
  assign cs_wr_en_o = jpeg_wr_en || link_wr_en;
  assign cs_wr_slot_o = link_wr_en ? link_wr_slot : jpeg_wr_slot;
  assign cs_wr_block_o = link_wr_en ? link_wr_block : jpeg_wr_block;
  assign cs_wr_u_o = link_wr_en ? link_wr_u : jpeg_wr_u;
  assign cs_wr_col_o = link_wr_en ? link_wr_col : jpeg_wr_col;
  assign cs_commit_valid_o = jpeg_commit_valid || link_commit_valid;
  assign cs_commit_o = link_commit_valid ? link_commit : jpeg_commit;
  assign slice_bits_valid_o = jpeg_slice_valid || link_slice_valid;
  assign slice_bits_o = link_slice_valid ? link_slice_bits : jpeg_slice_bits;
  assign ev_fallback_o = jpeg_fallback || link_fallback;

  // length lanes, the check owns them from frame start until its verdict
  assign len_rd_valid_o = lanes_active ? check_rd_valid : count_rd_valid | link_rd_valid;
  assign len_rd_dflt_o = lanes_active ? check_rd_dflt : link_rd_valid != '0 ? link_rd_dflt : '0;
  assign len_rd_table_o  = lanes_active ? check_rd_table : link_rd_valid != '0 ? link_rd_table
      : count_rd_table;
  assign len_rd_symbol_o = lanes_active ? check_rd_symbol : link_rd_valid != '0 ? link_rd_symbol
      : count_rd_symbol;

  // checks
  `JV_ASSERT_HS(job_hs_a, job_valid_i, job_ready_o, job_i)
  `JV_ASSERT_NEVER(lane_overlap_a, lanes_active && (count_rd_valid != '0 || link_rd_valid != '0))
  `JV_ASSERT_NEVER(path_lanes_a, count_rd_valid != '0 && link_rd_valid != '0)
  `JV_ASSERT(owned_jobs_a, $countones(owned_q) == queue_count + result_valid + guard_busy)
  `JV_ASSERT(queue_owned_a, queue_count <= 2'($countones(owned_q)))
  `JV_ASSERT(rx_queued_a, rx_count <= queue_count)
  `JV_ASSERT_NEVER(commit_unowned_a, commit && !owned_q[jpeg_commit.slot])
  `JV_ASSERT_NEVER(write_unowned_a, jpeg_wr_en && !owned_q[jpeg_wr_slot])
  `JV_ASSERT_NEVER(write_busy_slot_a, cs_wr_en_o && !cs_free_i[cs_wr_slot_o])
  `JV_ASSERT_NEVER(path_slot_a, (jpeg_rd_en && link_rd_en) || (jpeg_free && link_free))
  `JV_ASSERT_NEVER(path_xfm_a, jpeg_in_valid && link_in_valid)
  `JV_ASSERT_NEVER(path_write_a, jpeg_wr_en && link_wr_en)
  `JV_ASSERT_NEVER(path_commit_a, jpeg_commit_valid && link_commit_valid)
  `JV_ASSERT_NEVER(link_owned_a, link && owned_q != '0)
  `JV_ASSERT_NEVER(idle_work_a, md_idle_o && (feed_busy || count_busy || guard_busy || head_valid))
  `JV_ASSERT_NEVER(begin_busy_a, frame_begin_i && !md_idle_o)
  `JV_ASSERT_KNOWN(commit_valid_known_a, cs_commit_valid_o)
  `JV_ASSERT_KNOWN(job_ready_known_a, job_ready_o)
  `JV_ASSERT_NEVER(jpeg_drop_a, job_valid_i && !link && job_i.kind == JOB_DROP)

endmodule

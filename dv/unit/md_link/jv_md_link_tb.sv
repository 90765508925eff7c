module jv_md_link_tb
  import jv_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  jv_desc_t                                     desc_i,
    input  logic                                         frame_begin_i,
    input  logic                                         qt_min_ok_i,
    input  logic           [            1:0][   Q_W-1:0] qt_dc_i,
    output logic                                         verdict_valid_o,
    output logic                                         verdict_reject_o,
    input  logic                                         job_valid_i,
    output logic                                         job_ready_o,
    input  jv_job_t                                      job_i,
    input  logic                                         huff_dflt_i,
    input  logic                                         pk_abort_i,
    input  jv_rows_t                                     recw_lost_i,
    input  jv_rows_t                                     pk_lost_i,
    input  logic                                         loss_valid_i,
    output logic                                         loss_ready_o,
    input  jv_loss_t                                     loss_i,
    output logic                                         loss_busy_o,
    output logic                                         loss_pending_o,
    output logic                                         lost_hdr_o,
    output logic                                         resend_o,
    output jv_band_t                                     band_o,
    output logic           [MAX_MB_COLS-1:0]             left_map_o,
    output logic                                         ev_loss_err_o,
    output logic                                         ev_loss_intra_o,
    output logic                                         slot_rd_en_o,
    output logic                                         slot_rd_slot_o,
    output logic           [     BEAT_W-1:0]             slot_rd_beat_o,
    input  logic           [     REC_DW-1:0]             slot_rd_data_i,
    output logic                                         slot_free_o,
    output logic                                         slot_free_id_o,
    output logic           [  LEN_LANES-1:0]             len_rd_valid_o,
    output logic           [  LEN_LANES-1:0]             len_rd_dflt_o,
    output jv_table_e      [  LEN_LANES-1:0]             len_rd_table_o,
    output logic           [  LEN_LANES-1:0][ SYM_W-1:0] len_rd_symbol_o,
    input  logic           [  LEN_LANES-1:0][CLEN_W-1:0] len_rd_len_i,
    output logic                                         cs_wr_en_o,
    output logic                                         cs_wr_slot_o,
    output logic           [      BLK_W-1:0]             cs_wr_block_o,
    output logic           [            2:0]             cs_wr_u_o,
    output logic           [            7:0][COEF_W-1:0] cs_wr_col_o,
    input  logic           [            1:0]             cs_free_i,
    output logic                                         cs_commit_valid_o,
    input  logic                                         cs_commit_ready_i,
    output jv_mcu_info_t                                 cs_commit_o,
    output logic                                         rs_wr_en_o,
    output logic                                         rs_wr_slot_o,
    output logic           [PART_BEAT_W-1:0]             rs_wr_beat_o,
    output logic           [     REC_DW-1:0]             rs_wr_data_o,
    input  logic           [            1:0]             rs_free_i,
    output logic                                         rs_commit_valid_o,
    input  logic                                         rs_commit_ready_i,
    output jv_recon_info_t                               rs_commit_o,
    output logic                                         rcp_rd_en_o,
    output logic                                         rcp_rd_table_o,
    output logic           [            2:0]             rcp_rd_col_o,
    input  logic           [            7:0][ RCP_W-1:0] rcp_rd_data_i,
    output logic                                         qcol_rd_en_o,
    output logic                                         qcol_rd_table_o,
    output logic           [            2:0]             qcol_rd_col_o,
    input  logic           [            7:0][   Q_W-1:0] qcol_rd_data_i,
    output logic                                         md_idle_o,
    output logic                                         slice_bits_valid_o,
    output logic           [   RESULT_W-1:0]             slice_bits_o,
    output logic                                         fb_bound_valid_o,
    output logic           [   RESULT_W-1:0]             fb_bound_o,
    output logic                                         ev_reject_o,
    output logic                                         ev_fallback_o,
    output logic                                         ref_buf_o,
    output logic                                         intra_req_o
);

  // transform
  logic xfm_in_valid;
  logic [7:0][RESID_W-1:0] xfm_in_row;
  jv_xfm_tag_t xfm_in_tag;
  logic xfm_out_valid;
  logic [7:0][COEF_W-1:0] xfm_out_col;
  logic [2:0] xfm_out_u;
  jv_xfm_tag_t xfm_out_tag;
  logic inv_valid;
  logic [7:0][INV_W-1:0] inv_row;
  logic [2:0] inv_y;
  jv_xfm_tag_t inv_tag;

  jv_xfm u_xfm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (xfm_in_valid),
      .in_row_i       (xfm_in_row),
      .in_tag_i       (xfm_in_tag),
      .out_valid_o    (xfm_out_valid),
      .out_col_o      (xfm_out_col),
      .out_u_o        (xfm_out_u),
      .out_tag_o      (xfm_out_tag),
      .inv_valid_o    (inv_valid),
      .inv_row_o      (inv_row),
      .inv_y_o        (inv_y),
      .inv_tag_o      (inv_tag),
      .rcp_rd_en_o    (rcp_rd_en_o),
      .rcp_rd_table_o (rcp_rd_table_o),
      .rcp_rd_col_o   (rcp_rd_col_o),
      .rcp_rd_data_i  (rcp_rd_data_i),
      .qcol_rd_en_o   (qcol_rd_en_o),
      .qcol_rd_table_o(qcol_rd_table_o),
      .qcol_rd_col_o  (qcol_rd_col_o),
      .qcol_rd_data_i (qcol_rd_data_i)
  );

  // intra candidate
  logic intra_mb_valid;
  logic intra_mb_ready;
  logic [MCU_W-1:0] intra_mb_x;
  logic [MCU_W-1:0] intra_mb_y;
  logic intra_mb_top;
  logic intra_mb_left;
  logic intra_src_valid;
  logic [PART_BEAT_W-1:0] intra_src_beat;
  logic [REC_DW-1:0] intra_src_data;
  logic intra_res_valid;
  logic intra_res_ready;
  logic [7:0][RESID_W-1:0] intra_res_row;
  jv_xfm_tag_t intra_res_tag;
  logic intra_mode_valid;
  logic [1:0] intra_mode_block;
  jv_intra_mode_e intra_mode;
  logic intra_rec_valid;
  logic [7:0][PIX_W-1:0] intra_rec_row;
  logic [2:0] intra_rec_y;
  logic [BLK_W-1:0] intra_rec_block;
  logic intra_done;
  logic intra_cm_valid;
  logic [PART_BEAT_W-1:0] intra_cm_beat;
  logic [REC_DW-1:0] intra_cm_data;

  jv_intra u_intra (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_i       (desc_i),
      .frame_begin_i(frame_begin_i),
      .mb_valid_i   (intra_mb_valid),
      .mb_ready_o   (intra_mb_ready),
      .mb_x_i       (intra_mb_x),
      .mb_y_i       (intra_mb_y),
      .mb_top_i     (intra_mb_top),
      .mb_left_i    (intra_mb_left),
      .src_valid_i  (intra_src_valid),
      .src_beat_i   (intra_src_beat),
      .src_data_i   (intra_src_data),
      .res_valid_o  (intra_res_valid),
      .res_ready_i  (intra_res_ready),
      .res_row_o    (intra_res_row),
      .res_tag_o    (intra_res_tag),
      .mode_valid_o (intra_mode_valid),
      .mode_block_o (intra_mode_block),
      .mode_o       (intra_mode),
      .inv_valid_i  (inv_valid),
      .inv_row_i    (inv_row),
      .inv_y_i      (inv_y),
      .inv_tag_i    (inv_tag),
      .rec_valid_o  (intra_rec_valid),
      .rec_row_o    (intra_rec_row),
      .rec_y_o      (intra_rec_y),
      .rec_block_o  (intra_rec_block),
      .done_o       (intra_done),
      .cm_valid_i   (intra_cm_valid),
      .cm_beat_i    (intra_cm_beat),
      .cm_data_i    (intra_cm_data)
  );

  // mode decision
  jv_md u_md (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .frame_begin_i     (frame_begin_i),
      .qt_min_ok_i       (qt_min_ok_i),
      .qt_dc_i           (qt_dc_i),
      .verdict_valid_o   (verdict_valid_o),
      .verdict_reject_o  (verdict_reject_o),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready_o),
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
      .slot_rd_en_o      (slot_rd_en_o),
      .slot_rd_slot_o    (slot_rd_slot_o),
      .slot_rd_beat_o    (slot_rd_beat_o),
      .slot_rd_data_i    (slot_rd_data_i),
      .slot_free_o       (slot_free_o),
      .slot_free_id_o    (slot_free_id_o),
      .xfm_in_valid_o    (xfm_in_valid),
      .xfm_in_row_o      (xfm_in_row),
      .xfm_in_tag_o      (xfm_in_tag),
      .xfm_out_valid_i   (xfm_out_valid),
      .xfm_out_col_i     (xfm_out_col),
      .xfm_out_u_i       (xfm_out_u),
      .xfm_out_tag_i     (xfm_out_tag),
      .xfm_inv_valid_i   (inv_valid),
      .xfm_inv_row_i     (inv_row),
      .xfm_inv_y_i       (inv_y),
      .xfm_inv_tag_i     (inv_tag),
      .len_rd_valid_o    (len_rd_valid_o),
      .len_rd_dflt_o     (len_rd_dflt_o),
      .len_rd_table_o    (len_rd_table_o),
      .len_rd_symbol_o   (len_rd_symbol_o),
      .len_rd_len_i      (len_rd_len_i),
      .pk_mcu_done_i     (1'b0),
      .pk_data_bits_i    ('0),
      .cs_wr_en_o        (cs_wr_en_o),
      .cs_wr_slot_o      (cs_wr_slot_o),
      .cs_wr_block_o     (cs_wr_block_o),
      .cs_wr_u_o         (cs_wr_u_o),
      .cs_wr_col_o       (cs_wr_col_o),
      .cs_free_i         (cs_free_i),
      .cs_commit_valid_o (cs_commit_valid_o),
      .cs_commit_ready_i (cs_commit_ready_i),
      .cs_commit_o       (cs_commit_o),
      .intra_mb_valid_o  (intra_mb_valid),
      .intra_mb_ready_i  (intra_mb_ready),
      .intra_mb_x_o      (intra_mb_x),
      .intra_mb_y_o      (intra_mb_y),
      .intra_mb_top_o    (intra_mb_top),
      .intra_mb_left_o   (intra_mb_left),
      .intra_src_valid_o (intra_src_valid),
      .intra_src_beat_o  (intra_src_beat),
      .intra_src_data_o  (intra_src_data),
      .intra_res_valid_i (intra_res_valid),
      .intra_res_ready_o (intra_res_ready),
      .intra_res_row_i   (intra_res_row),
      .intra_res_tag_i   (intra_res_tag),
      .intra_mode_valid_i(intra_mode_valid),
      .intra_mode_block_i(intra_mode_block),
      .intra_mode_i      (intra_mode),
      .intra_rec_valid_i (intra_rec_valid),
      .intra_rec_row_i   (intra_rec_row),
      .intra_rec_y_i     (intra_rec_y),
      .intra_rec_block_i (intra_rec_block),
      .intra_done_i      (intra_done),
      .intra_cm_valid_o  (intra_cm_valid),
      .intra_cm_beat_o   (intra_cm_beat),
      .intra_cm_data_o   (intra_cm_data),
      .rs_wr_en_o        (rs_wr_en_o),
      .rs_wr_slot_o      (rs_wr_slot_o),
      .rs_wr_beat_o      (rs_wr_beat_o),
      .rs_wr_data_o      (rs_wr_data_o),
      .rs_free_i         (rs_free_i),
      .rs_commit_valid_o (rs_commit_valid_o),
      .rs_commit_ready_i (rs_commit_ready_i),
      .rs_commit_o       (rs_commit_o),
      .md_idle_o         (md_idle_o),
      .slice_bits_valid_o(slice_bits_valid_o),
      .slice_bits_o      (slice_bits_o),
      .fb_bound_valid_o  (fb_bound_valid_o),
      .fb_bound_o        (fb_bound_o),
      .ev_reject_o       (ev_reject_o),
      .ev_fallback_o     (ev_fallback_o),
      .ref_buf_o         (ref_buf_o),
      .intra_req_o       (intra_req_o)
  );

endmodule

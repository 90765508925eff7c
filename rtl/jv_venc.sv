`include "jv_assert.svh"

module jv_venc
  import jv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // apb4 slave
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [    APB_AW-1:0] apb_paddr_i,
    input  logic [    APB_DW-1:0] apb_pwdata_i,
    input  logic [  APB_DW/8-1:0] apb_pstrb_i,
    input  logic [APB_PROT_W-1:0] apb_pprot_i,
    output logic [    APB_DW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // record input
    input  logic              rec_tvalid_i,
    output logic              rec_tready_o,
    input  logic [REC_DW-1:0] rec_tdata_i,
    input  logic              rec_tlast_i,

    // bitstream output
    output logic             bs_tvalid_o,
    input  logic             bs_tready_i,
    output logic [BS_DW-1:0] bs_tdata_o,
    output logic [BS_KW-1:0] bs_tkeep_o,
    output logic             bs_tlast_o,
    output logic [BS_UW-1:0] bs_tuser_o,

    // reference write master
    output logic                   axi_awvalid_o,
    input  logic                   axi_awready_i,
    output logic [    AXI_IDW-1:0] axi_awid_o,
    output logic [     AXI_AW-1:0] axi_awaddr_o,
    output logic [  AXI_LEN_W-1:0] axi_awlen_o,
    output logic [ AXI_SIZE_W-1:0] axi_awsize_o,
    output logic [AXI_BURST_W-1:0] axi_awburst_o,
    output logic [AXI_CACHE_W-1:0] axi_awcache_o,
    output logic [ AXI_PROT_W-1:0] axi_awprot_o,
    output logic                   axi_wvalid_o,
    input  logic                   axi_wready_i,
    output logic [     AXI_DW-1:0] axi_wdata_o,
    output logic [   AXI_DW/8-1:0] axi_wstrb_o,
    output logic                   axi_wlast_o,
    input  logic                   axi_bvalid_i,
    output logic                   axi_bready_o,
    input  logic [    AXI_IDW-1:0] axi_bid_i,
    input  logic [ AXI_RESP_W-1:0] axi_bresp_i,

    // loss report
    input  logic               loss_valid_i,
    output logic               loss_ready_o,
    input  logic [LOSS_FW-1:0] loss_frame_i,
    input  logic [LOSS_SW-1:0] loss_slice_i,
    input  logic               loss_header_i,

    output logic irq_o
);

  logic                                            rst_n;

  // registers and shadow
  logic                                            init_done;
  logic                                            sweep_valid;
  logic           [    SWEEP_W-1:0]                sweep_index;
  logic                                            frame_start;
  logic                                            frame_open;
  logic                                            frame_begin;
  jv_desc_t                                        desc;
  logic                                            rcp_rd_en;
  logic                                            rcp_rd_table;
  logic           [       UV_W-1:0]                rcp_rd_col;
  logic           [            7:0][    RCP_W-1:0] rcp_rd_data;
  logic                                            qt_rd_en;
  logic                                            qt_rd_table;
  logic           [ COEF_IDX_W-1:0]                qt_rd_index;
  logic           [        Q_W-1:0]                qt_rd_data;
  jv_event_t                                       events;
  logic                                            slice_bits_valid;
  logic           [   RESULT_W-1:0]                slice_bits;
  logic                                            slice_bytes_valid;
  logic           [   RESULT_W-1:0]                slice_bytes;
  logic                                            build_cycles_valid;
  logic           [   RESULT_W-1:0]                build_cycles;
  logic                                            fb_bound_valid;
  logic           [   RESULT_W-1:0]                fb_bound;
  logic                                            build_busy;
  logic                                            set_pending;
  jv_set_e                                         cur_set;

  // record intake
  logic                                            frame_done;
  logic                                            verdict_valid;
  logic                                            verdict_reject;
  logic                                            abort;
  logic                                            hdr_done;
  logic                                            md_idle;
  logic                                            sym_le1;
  logic                                            job_valid;
  logic                                            job_ready;
  jv_job_t                                         job;
  logic                                            slot_rd_en;
  logic                                            slot_rd_slot;
  logic           [     BEAT_W-1:0]                slot_rd_beat;
  logic           [     REC_DW-1:0]                slot_rd_data;
  logic                                            slot_free;
  logic                                            slot_free_id;
  logic                                            ev_short;
  logic                                            ev_long;
  logic                                            ev_order;
  logic                                            ev_cut;
  logic                                            ev_extra;

  // transform
  logic                                            xfm_in_valid;
  logic           [            7:0][  RESID_W-1:0] xfm_in_row;
  jv_xfm_tag_t                                     xfm_in_tag;
  logic                                            xfm_out_valid;
  logic           [            7:0][   COEF_W-1:0] xfm_out_col;
  logic           [       UV_W-1:0]                xfm_out_u;
  jv_xfm_tag_t                                     xfm_out_tag;
  logic                                            xfm_inv_valid;
  logic           [            7:0][    INV_W-1:0] xfm_inv_row;
  logic           [       UV_W-1:0]                xfm_inv_y;
  jv_xfm_tag_t                                     xfm_inv_tag;
  logic                                            qcol_rd_en;
  logic                                            qcol_rd_table;
  logic           [       UV_W-1:0]                qcol_rd_col;
  logic           [            1:0][      Q_W-1:0] qt_dc;

  // intra candidate
  logic                                            intra_mb_valid;
  logic                                            intra_mb_ready;
  logic           [      MCU_W-1:0]                intra_mb_x;
  logic           [      MCU_W-1:0]                intra_mb_y;
  logic                                            intra_mb_top;
  logic                                            intra_mb_left;
  logic                                            intra_src_valid;
  logic           [PART_BEAT_W-1:0]                intra_src_beat;
  logic           [     REC_DW-1:0]                intra_src_data;
  logic                                            intra_res_valid;
  logic                                            intra_res_ready;
  logic           [            7:0][  RESID_W-1:0] intra_res_row;
  jv_xfm_tag_t                                     intra_res_tag;
  logic                                            intra_mode_valid;
  logic           [            1:0]                intra_mode_block;
  jv_intra_mode_e                                  intra_mode;
  logic                                            intra_rec_valid;
  logic           [            7:0][    PIX_W-1:0] intra_rec_row;
  logic           [       UV_W-1:0]                intra_rec_y;
  logic           [      BLK_W-1:0]                intra_rec_block;
  logic                                            intra_done;
  logic                                            intra_cm_valid;
  logic           [PART_BEAT_W-1:0]                intra_cm_beat;
  logic           [     REC_DW-1:0]                intra_cm_data;

  // reconstruction slots and reference writes
  logic                                            rs_wr_en;
  logic                                            rs_wr_slot;
  logic           [PART_BEAT_W-1:0]                rs_wr_beat;
  logic           [     REC_DW-1:0]                rs_wr_data;
  logic           [            1:0]                rs_free;
  logic                                            rs_commit_valid;
  logic                                            rs_commit_ready;
  jv_recon_info_t                                  rs_commit;
  logic                                            recw_idle;
  logic                                            recw_bready;
  logic                                            ev_axi_err;
  jv_rows_t                                        recw_lost;
  logic                                            ref_buf;
  logic                                            intra_req;

  // loss reports and refresh
  jv_loss_t                                        loss;
  logic                                            loss_valid;
  logic                                            loss_ready;
  logic                                            loss_busy;
  logic                                            loss_pending;
  logic                                            lost_hdr;
  logic                                            resend;
  jv_band_t                                        band;
  logic           [MAX_MB_COLS-1:0]                left_map;
  logic                                            ev_loss_err;
  logic                                            ev_loss_intra;

  // invalid rows and the table set of each slice
  jv_rows_t                                        pack_lost;
  logic                                            huff_new_dflt;

  // length lanes
  logic           [  LEN_LANES-1:0]                len_rd_valid;
  logic           [  LEN_LANES-1:0]                len_rd_dflt;
  jv_table_e      [  LEN_LANES-1:0]                len_rd_table;
  logic           [  LEN_LANES-1:0][    SYM_W-1:0] len_rd_symbol;
  logic           [  LEN_LANES-1:0][   CLEN_W-1:0] len_rd_len;

  // coefficient slots
  logic                                            cs_wr_en;
  logic                                            cs_wr_slot;
  logic           [      BLK_W-1:0]                cs_wr_block;
  logic           [       UV_W-1:0]                cs_wr_u;
  logic           [            7:0][   COEF_W-1:0] cs_wr_col;
  logic           [            1:0]                cs_free;
  logic                                            cs_commit_valid;
  logic                                            cs_commit_ready;
  jv_mcu_info_t                                    cs_commit;
  logic                                            ev_reject;
  logic                                            ev_fallback;

  // symbols and histogram
  logic                                            sym_valid;
  logic                                            sym_ready;
  jv_sym_t                                         sym;
  logic           [      MCU_W-1:0]                sym_row;
  logic                                            sym_dflt;
  logic                                            hist_valid;
  logic                                            hist_ready;
  jv_table_e                                       hist_table;
  logic           [      SYM_W-1:0]                hist_symbol;
  logic                                            hist_frame_end;

  // code look-up
  logic                                            parity_err;
  logic                                            lk_valid;
  logic                                            lk_dflt;
  jv_table_e                                       lk_table;
  logic           [      SYM_W-1:0]                lk_symbol;
  logic           [     CODE_W-1:0]                lk_code;
  logic           [     CLEN_W-1:0]                lk_len;
  logic                                            lk_perr;
  logic                                            dht_rd_en;
  logic           [  DHT_TBL_W-1:0]                dht_rd_table;
  logic           [  DHT_IDX_W-1:0]                dht_rd_index;
  logic           [ DHT_BYTE_W-1:0]                dht_rd_data;
  logic           [ DHT_TABLES-1:0][DHT_IDX_W-1:0] dht_count;
  logic                                            ev_build_done;
  logic           [   SET_ID_W-1:0]                set_id;
  logic                                            set_changed;
  logic           [            7:0][      Q_W-1:0] qcol_rd_data;
  logic                                            qt_min_ok;
  logic                                            pack_frame_done;
  logic                                            pack_ev_frame_done;

  // packer
  logic                                            pk_mcu_done;
  logic           [   BUDGET_W-1:0]                pk_data_bits;
  logic                                            ev_parity;
  logic                                            ev_frame_done;

  jv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // event collection
  always_comb begin
    events                = '0;
    events[EV_SHORT_REC]  = ev_short;
    events[EV_LONG_REC]   = ev_long;
    events[EV_ORDER]      = ev_order;
    events[EV_CUT_SHORT]  = ev_cut;
    events[EV_EXTRA_REC]  = ev_extra;
    events[EV_PARITY]     = ev_parity;
    events[EV_REJECT]     = ev_reject;
    events[EV_FALLBACK]   = ev_fallback;
    events[EV_FRAME_DONE] = ev_frame_done;
    events[EV_BUILD_DONE] = ev_build_done;
    events[EV_AXI_ERR]    = ev_axi_err;
    events[EV_LOSS_ERR]   = ev_loss_err;
    events[EV_LOSS_INTRA] = ev_loss_intra;
  end

  // reports wait for the end of the reset sweep like every other port
  assign loss.frame   = loss_frame_i;
  assign loss.slice   = loss_slice_i;
  assign loss.header  = loss_header_i;
  assign loss_valid   = loss_valid_i && init_done;
  assign loss_ready_o = loss_ready && init_done;

  jv_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .apb_pstrb_i         (apb_pstrb_i),
      .apb_pprot_i         (apb_pprot_i),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pready_o        (apb_pready_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .loss_valid_i        (loss_valid_i),
      .loss_ready_i        (loss_ready_o),
      .loss_pending_i      (loss_pending),
      .lost_hdr_i          (lost_hdr),
      .band_i              (band),
      .irq_o               (irq_o),
      .init_done_o         (init_done),
      .sweep_valid_o       (sweep_valid),
      .sweep_index_o       (sweep_index),
      .frame_start_i       (frame_start),
      .frame_open_i        (frame_open),
      .frame_begin_o       (frame_begin),
      .desc_o              (desc),
      .rcp_rd_en_i         (rcp_rd_en),
      .rcp_rd_table_i      (rcp_rd_table),
      .rcp_rd_col_i        (rcp_rd_col),
      .rcp_rd_data_o       (rcp_rd_data),
      .qt_rd_en_i          (qt_rd_en),
      .qt_rd_table_i       (qt_rd_table),
      .qt_rd_index_i       (qt_rd_index),
      .qt_rd_data_o        (qt_rd_data),
      .qcol_rd_en_i        (qcol_rd_en),
      .qcol_rd_table_i     (qcol_rd_table),
      .qcol_rd_col_i       (qcol_rd_col),
      .qcol_rd_data_o      (qcol_rd_data),
      .qt_min_ok_o         (qt_min_ok),
      .qt_dc_o             (qt_dc),
      .ref_buf_i           (ref_buf),
      .intra_req_i         (intra_req),
      .event_i             (events),
      .slice_bits_valid_i  (slice_bits_valid),
      .slice_bits_i        (slice_bits),
      .slice_bytes_valid_i (slice_bytes_valid),
      .slice_bytes_i       (slice_bytes),
      .build_cycles_valid_i(build_cycles_valid),
      .build_cycles_i      (build_cycles),
      .fb_bound_valid_i    (fb_bound_valid),
      .fb_bound_i          (fb_bound),
      .build_busy_i        (build_busy),
      .set_pending_i       (set_pending),
      .cur_set_i           (cur_set)
  );

  jv_mbuf u_mbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .rec_tvalid_i    (rec_tvalid_i),
      .rec_tready_o    (rec_tready_o),
      .rec_tdata_i     (rec_tdata_i),
      .rec_tlast_i     (rec_tlast_i),
      .frame_start_o   (frame_start),
      .frame_open_o    (frame_open),
      .desc_i          (desc),
      .frame_begin_i   (frame_begin),
      .build_busy_i    (build_busy),
      .loss_busy_i     (loss_busy),
      .frame_done_i    (frame_done),
      .verdict_valid_i (verdict_valid),
      .verdict_reject_i(verdict_reject),
      .abort_i         (abort),
      .hdr_done_i      (hdr_done),
      .md_idle_i       (md_idle),
      .sym_le1_i       (sym_le1),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .slot_rd_en_i    (slot_rd_en),
      .slot_rd_slot_i  (slot_rd_slot),
      .slot_rd_beat_i  (slot_rd_beat),
      .slot_rd_data_o  (slot_rd_data),
      .slot_free_i     (slot_free),
      .slot_free_id_i  (slot_free_id),
      .ev_short_o      (ev_short),
      .ev_long_o       (ev_long),
      .ev_order_o      (ev_order),
      .ev_cut_o        (ev_cut),
      .ev_extra_o      (ev_extra)
  );

  jv_md u_md (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .desc_i            (desc),
      .frame_begin_i     (frame_begin),
      .qt_min_ok_i       (qt_min_ok),
      .qt_dc_i           (qt_dc),
      .verdict_valid_o   (verdict_valid),
      .verdict_reject_o  (verdict_reject),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .huff_dflt_i       (huff_new_dflt),
      .pk_abort_i        (abort),
      .recw_lost_i       (recw_lost),
      .pk_lost_i         (pack_lost),
      .slot_rd_en_o      (slot_rd_en),
      .slot_rd_slot_o    (slot_rd_slot),
      .slot_rd_beat_o    (slot_rd_beat),
      .slot_rd_data_i    (slot_rd_data),
      .slot_free_o       (slot_free),
      .slot_free_id_o    (slot_free_id),
      .xfm_in_valid_o    (xfm_in_valid),
      .xfm_in_row_o      (xfm_in_row),
      .xfm_in_tag_o      (xfm_in_tag),
      .xfm_out_valid_i   (xfm_out_valid),
      .xfm_out_col_i     (xfm_out_col),
      .xfm_out_u_i       (xfm_out_u),
      .xfm_out_tag_i     (xfm_out_tag),
      .xfm_inv_valid_i   (xfm_inv_valid),
      .xfm_inv_row_i     (xfm_inv_row),
      .xfm_inv_y_i       (xfm_inv_y),
      .xfm_inv_tag_i     (xfm_inv_tag),
      .len_rd_valid_o    (len_rd_valid),
      .len_rd_dflt_o     (len_rd_dflt),
      .len_rd_table_o    (len_rd_table),
      .len_rd_symbol_o   (len_rd_symbol),
      .len_rd_len_i      (len_rd_len),
      .pk_mcu_done_i     (pk_mcu_done),
      .pk_data_bits_i    (pk_data_bits),
      .cs_wr_en_o        (cs_wr_en),
      .cs_wr_slot_o      (cs_wr_slot),
      .cs_wr_block_o     (cs_wr_block),
      .cs_wr_u_o         (cs_wr_u),
      .cs_wr_col_o       (cs_wr_col),
      .cs_free_i         (cs_free),
      .cs_commit_valid_o (cs_commit_valid),
      .cs_commit_ready_i (cs_commit_ready),
      .cs_commit_o       (cs_commit),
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
      .rs_wr_en_o        (rs_wr_en),
      .rs_wr_slot_o      (rs_wr_slot),
      .rs_wr_beat_o      (rs_wr_beat),
      .rs_wr_data_o      (rs_wr_data),
      .rs_free_i         (rs_free),
      .rs_commit_valid_o (rs_commit_valid),
      .rs_commit_ready_i (rs_commit_ready),
      .rs_commit_o       (rs_commit),
      .md_idle_o         (md_idle),
      .slice_bits_valid_o(slice_bits_valid),
      .slice_bits_o      (slice_bits),
      .fb_bound_valid_o  (fb_bound_valid),
      .fb_bound_o        (fb_bound),
      .ev_reject_o       (ev_reject),
      .ev_fallback_o     (ev_fallback),
      .ref_buf_o         (ref_buf),
      .intra_req_o       (intra_req),
      .loss_valid_i      (loss_valid),
      .loss_ready_o      (loss_ready),
      .loss_i            (loss),
      .loss_busy_o       (loss_busy),
      .loss_pending_o    (loss_pending),
      .lost_hdr_o        (lost_hdr),
      .resend_o          (resend),
      .band_o            (band),
      .left_map_o        (left_map),
      .ev_loss_err_o     (ev_loss_err),
      .ev_loss_intra_o   (ev_loss_intra)
  );

  jv_xfm u_xfm (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .in_valid_i     (xfm_in_valid),
      .in_row_i       (xfm_in_row),
      .in_tag_i       (xfm_in_tag),
      .out_valid_o    (xfm_out_valid),
      .out_col_o      (xfm_out_col),
      .out_u_o        (xfm_out_u),
      .out_tag_o      (xfm_out_tag),
      .inv_valid_o    (xfm_inv_valid),
      .inv_row_o      (xfm_inv_row),
      .inv_y_o        (xfm_inv_y),
      .inv_tag_o      (xfm_inv_tag),
      .rcp_rd_en_o    (rcp_rd_en),
      .rcp_rd_table_o (rcp_rd_table),
      .rcp_rd_col_o   (rcp_rd_col),
      .rcp_rd_data_i  (rcp_rd_data),
      .qcol_rd_en_o   (qcol_rd_en),
      .qcol_rd_table_o(qcol_rd_table),
      .qcol_rd_col_o  (qcol_rd_col),
      .qcol_rd_data_i (qcol_rd_data)
  );

  jv_intra u_intra (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .desc_i       (desc),
      .frame_begin_i(frame_begin),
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
      .inv_valid_i  (xfm_inv_valid),
      .inv_row_i    (xfm_inv_row),
      .inv_y_i      (xfm_inv_y),
      .inv_tag_i    (xfm_inv_tag),
      .rec_valid_o  (intra_rec_valid),
      .rec_row_o    (intra_rec_row),
      .rec_y_o      (intra_rec_y),
      .rec_block_o  (intra_rec_block),
      .done_o       (intra_done),
      .cm_valid_i   (intra_cm_valid),
      .cm_beat_i    (intra_cm_beat),
      .cm_data_i    (intra_cm_data)
  );

  jv_recw u_recw (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .desc_i           (desc),
      .rs_wr_en_i       (rs_wr_en),
      .rs_wr_slot_i     (rs_wr_slot),
      .rs_wr_beat_i     (rs_wr_beat),
      .rs_wr_data_i     (rs_wr_data),
      .rs_free_o        (rs_free),
      .rs_commit_valid_i(rs_commit_valid),
      .rs_commit_ready_o(rs_commit_ready),
      .rs_commit_i      (rs_commit),
      .axi_awvalid_o    (axi_awvalid_o),
      .axi_awready_i    (axi_awready_i),
      .axi_awid_o       (axi_awid_o),
      .axi_awaddr_o     (axi_awaddr_o),
      .axi_awlen_o      (axi_awlen_o),
      .axi_awsize_o     (axi_awsize_o),
      .axi_awburst_o    (axi_awburst_o),
      .axi_awcache_o    (axi_awcache_o),
      .axi_awprot_o     (axi_awprot_o),
      .axi_wvalid_o     (axi_wvalid_o),
      .axi_wready_i     (axi_wready_i),
      .axi_wdata_o      (axi_wdata_o),
      .axi_wstrb_o      (axi_wstrb_o),
      .axi_wlast_o      (axi_wlast_o),
      .axi_bvalid_i     (axi_bvalid_i && init_done),
      .axi_bready_o     (recw_bready),
      .axi_bid_i        (axi_bid_i),
      .axi_bresp_i      (axi_bresp_i),
      .idle_o           (recw_idle),
      .ev_axi_err_o     (ev_axi_err),
      .lost_o           (recw_lost)
  );

  jv_sym u_sym (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .desc_i           (desc),
      .frame_begin_i    (frame_begin),
      .cs_wr_en_i       (cs_wr_en),
      .cs_wr_slot_i     (cs_wr_slot),
      .cs_wr_block_i    (cs_wr_block),
      .cs_wr_u_i        (cs_wr_u),
      .cs_wr_col_i      (cs_wr_col),
      .cs_free_o        (cs_free),
      .cs_commit_valid_i(cs_commit_valid),
      .cs_commit_ready_o(cs_commit_ready),
      .cs_commit_i      (cs_commit),
      .sym_valid_o      (sym_valid),
      .sym_ready_i      (sym_ready),
      .sym_o            (sym),
      .sym_row_o        (sym_row),
      .sym_dflt_o       (sym_dflt),
      .hist_valid_o     (hist_valid),
      .hist_ready_i     (hist_ready),
      .hist_table_o     (hist_table),
      .hist_symbol_o    (hist_symbol),
      .hist_frame_end_o (hist_frame_end),
      .sym_le1_o        (sym_le1)
  );

  jv_huff u_huff (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .sweep_valid_i       (sweep_valid),
      .sweep_index_i       (sweep_index),
      .desc_i              (desc),
      .frame_begin_i       (frame_begin),
      .hist_valid_i        (hist_valid),
      .hist_ready_o        (hist_ready),
      .hist_table_i        (hist_table),
      .hist_symbol_i       (hist_symbol),
      .hist_frame_end_i    (hist_frame_end),
      .parity_err_i        (parity_err),
      .build_busy_o        (build_busy),
      .new_dflt_o          (huff_new_dflt),
      .lk_valid_i          (lk_valid),
      .lk_dflt_i           (lk_dflt),
      .lk_table_i          (lk_table),
      .lk_symbol_i         (lk_symbol),
      .lk_code_o           (lk_code),
      .lk_len_o            (lk_len),
      .lk_perr_o           (lk_perr),
      .len_rd_valid_i      (len_rd_valid),
      .len_rd_dflt_i       (len_rd_dflt),
      .len_rd_table_i      (len_rd_table),
      .len_rd_symbol_i     (len_rd_symbol),
      .len_rd_len_o        (len_rd_len),
      .dht_rd_en_i         (dht_rd_en),
      .dht_rd_table_i      (dht_rd_table),
      .dht_rd_index_i      (dht_rd_index),
      .dht_rd_data_o       (dht_rd_data),
      .dht_count_o         (dht_count),
      .cur_set_o           (cur_set),
      .set_id_o            (set_id),
      .set_changed_o       (set_changed),
      .set_pending_o       (set_pending),
      .build_cycles_valid_o(build_cycles_valid),
      .build_cycles_o      (build_cycles),
      .ev_build_done_o     (ev_build_done)
  );

  jv_pack u_pack (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .desc_i             (desc),
      .frame_begin_i      (frame_begin),
      .verdict_valid_i    (verdict_valid),
      .verdict_reject_i   (verdict_reject),
      .sym_valid_i        (sym_valid),
      .sym_ready_o        (sym_ready),
      .sym_i              (sym),
      .sym_row_i          (sym_row),
      .sym_dflt_i         (sym_dflt),
      .lk_valid_o         (lk_valid),
      .lk_dflt_o          (lk_dflt),
      .lk_table_o         (lk_table),
      .lk_symbol_o        (lk_symbol),
      .lk_code_i          (lk_code),
      .lk_len_i           (lk_len),
      .lk_perr_i          (lk_perr),
      .dht_rd_en_o        (dht_rd_en),
      .dht_rd_table_o     (dht_rd_table),
      .dht_rd_index_o     (dht_rd_index),
      .dht_rd_data_i      (dht_rd_data),
      .dht_count_i        (dht_count),
      .qt_rd_en_o         (qt_rd_en),
      .qt_rd_table_o      (qt_rd_table),
      .qt_rd_index_o      (qt_rd_index),
      .qt_rd_data_i       (qt_rd_data),
      .set_id_i           (set_id),
      .set_changed_i      (set_changed),
      .resend_i           (resend),
      .left_map_i         (left_map),
      .bs_tvalid_o        (bs_tvalid_o),
      .bs_tready_i        (bs_tready_i),
      .bs_tdata_o         (bs_tdata_o),
      .bs_tkeep_o         (bs_tkeep_o),
      .bs_tlast_o         (bs_tlast_o),
      .bs_tuser_o         (bs_tuser_o),
      .hdr_done_o         (hdr_done),
      .frame_done_o       (pack_frame_done),
      .abort_o            (abort),
      .ev_parity_o        (ev_parity),
      .lost_o             (pack_lost),
      .pk_mcu_done_o      (pk_mcu_done),
      .pk_data_bits_o     (pk_data_bits),
      .slice_bytes_valid_o(slice_bytes_valid),
      .slice_bytes_o      (slice_bytes),
      .ev_frame_done_o    (pack_ev_frame_done)
  );

  assign parity_err   = ev_parity;

  // responses wait for the end of the reset sweep like every other port
  assign axi_bready_o = recw_bready && init_done;

  // a link frame is done once its reference writes are answered too
  logic done_wait_q;
  logic done_event_q;
  logic writes_done;

  // the idle flag is taken a cycle late so that the last response sets FRAME_DONE two
  // edges after its own edge, as the last beat does
  logic recw_idle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      recw_idle_q <= 1'b1;
    end else begin
      recw_idle_q <= recw_idle;
    end
  end

  assign writes_done = desc.mode != MODE_LINK || recw_idle_q;
  assign frame_done = (pack_frame_done || done_wait_q) && writes_done;
  assign ev_frame_done = frame_done && (pack_frame_done ? pack_ev_frame_done : done_event_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      done_wait_q  <= 1'b0;
      done_event_q <= 1'b0;
    end else if (pack_frame_done && !writes_done) begin
      done_wait_q  <= 1'b1;
      done_event_q <= pack_ev_frame_done;
    end else if (writes_done) begin
      done_wait_q <= 1'b0;
    end
  end

  `JV_ASSERT_HS(rec_in_hs_a, rec_tvalid_i, rec_tready_o, {rec_tdata_i, rec_tlast_i})
  `JV_ASSERT_HS(loss_hs_a, loss_valid_i, loss_ready_o, {loss_frame_i, loss_slice_i, loss_header_i})
  `JV_ASSERT_HS(bs_out_hs_a, bs_tvalid_o, bs_tready_i, {bs_tdata_o, bs_tkeep_o, bs_tlast_o,
                                                        bs_tuser_o})
  `JV_ASSERT_NEVER(done_overlap_a, done_wait_q && pack_frame_done)

endmodule

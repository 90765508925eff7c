`include "jv_assert.svh"

module jv_md_link
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    parameter int unsigned CREDITS = 4
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  jv_desc_t                                                  desc_i,
    input  logic                                                      frame_begin_i,
    input  logic                                                      verdict_valid_i,
    input  logic                                                      verdict_reject_i,
    input  logic                                                      job_valid_i,
    output logic                                                      job_ready_o,
    input  jv_job_t                                                   job_i,
    input  logic                                                      huff_dflt_i,
    input  logic                                                      pk_abort_i,
    input  jv_rows_t                                                  recw_lost_i,
    input  jv_rows_t                                                  pk_lost_i,
    input  logic                                                      loss_valid_i,
    output logic                                                      loss_ready_o,
    input  jv_loss_t                                                  loss_i,
    output logic                                                      loss_busy_o,
    output logic                                                      loss_pending_o,
    output logic                                                      lost_hdr_o,
    output logic                                                      resend_o,
    output jv_band_t                                                  band_o,
    output logic           [MAX_MB_COLS-1:0]                          left_map_o,
    output logic                                                      ev_loss_err_o,
    output logic                                                      ev_loss_intra_o,
    output logic                                                      slot_rd_en_o,
    output logic                                                      slot_rd_slot_o,
    output logic           [     BEAT_W-1:0]                          slot_rd_beat_o,
    input  logic           [     REC_DW-1:0]                          slot_rd_data_i,
    output logic                                                      slot_free_o,
    output logic                                                      slot_free_id_o,
    output logic                                                      xfm_in_valid_o,
    output logic           [            7:0][RESID_W-1:0]             xfm_in_row_o,
    output jv_xfm_tag_t                                               xfm_in_tag_o,
    input  logic                                                      xfm_out_valid_i,
    input  logic           [            7:0][ COEF_W-1:0]             xfm_out_col_i,
    input  logic           [            2:0]                          xfm_out_u_i,
    input  jv_xfm_tag_t                                               xfm_out_tag_i,
    input  logic                                                      xfm_inv_valid_i,
    input  logic           [            7:0][  INV_W-1:0]             xfm_inv_row_i,
    input  logic           [            2:0]                          xfm_inv_y_i,
    input  jv_xfm_tag_t                                               xfm_inv_tag_i,
    output logic           [  LEN_LANES-1:0]                          len_rd_valid_o,
    output logic           [  LEN_LANES-1:0]                          len_rd_dflt_o,
    output jv_table_e      [  LEN_LANES-1:0]                          len_rd_table_o,
    output logic           [  LEN_LANES-1:0][  SYM_W-1:0]             len_rd_symbol_o,
    input  logic           [  LEN_LANES-1:0][ CLEN_W-1:0]             len_rd_len_i,
    input  logic           [            1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len_i,
    input  logic           [            1:0][ CLEN_W-1:0]             eob_len_i,
    input  logic           [            1:0][ CLEN_W-1:0]             zrl_len_i,
    input  logic           [            1:0][    Q_W-1:0]             qt_dc_i,
    input  logic           [   BUDGET_W-1:0]                          fb_current_i,
    input  logic           [   BUDGET_W-1:0]                          fb_default_i,
    output logic                                                      intra_mb_valid_o,
    input  logic                                                      intra_mb_ready_i,
    output logic           [      MCU_W-1:0]                          intra_mb_x_o,
    output logic           [      MCU_W-1:0]                          intra_mb_y_o,
    output logic                                                      intra_mb_top_o,
    output logic                                                      intra_mb_left_o,
    output logic                                                      intra_src_valid_o,
    output logic           [PART_BEAT_W-1:0]                          intra_src_beat_o,
    output logic           [     REC_DW-1:0]                          intra_src_data_o,
    input  logic                                                      intra_res_valid_i,
    output logic                                                      intra_res_ready_o,
    input  logic           [            7:0][RESID_W-1:0]             intra_res_row_i,
    input  jv_xfm_tag_t                                               intra_res_tag_i,
    input  logic                                                      intra_mode_valid_i,
    input  logic           [            1:0]                          intra_mode_block_i,
    input  jv_intra_mode_e                                            intra_mode_i,
    input  logic                                                      intra_rec_valid_i,
    input  logic           [            7:0][  PIX_W-1:0]             intra_rec_row_i,
    input  logic           [            2:0]                          intra_rec_y_i,
    input  logic           [      BLK_W-1:0]                          intra_rec_block_i,
    input  logic                                                      intra_done_i,
    output logic                                                      intra_cm_valid_o,
    output logic           [PART_BEAT_W-1:0]                          intra_cm_beat_o,
    output logic           [     REC_DW-1:0]                          intra_cm_data_o,
    output logic                                                      cs_wr_en_o,
    output logic                                                      cs_wr_slot_o,
    output logic           [      BLK_W-1:0]                          cs_wr_block_o,
    output logic           [            2:0]                          cs_wr_u_o,
    output logic           [            7:0][ COEF_W-1:0]             cs_wr_col_o,
    input  logic           [            1:0]                          cs_free_i,
    input  logic                                                      cs_slot_i,
    output logic                                                      cs_claim_o,
    output logic                                                      cs_commit_valid_o,
    input  logic                                                      cs_commit_ready_i,
    output jv_mcu_info_t                                              cs_commit_o,
    output logic                                                      rs_wr_en_o,
    output logic                                                      rs_wr_slot_o,
    output logic           [PART_BEAT_W-1:0]                          rs_wr_beat_o,
    output logic           [     REC_DW-1:0]                          rs_wr_data_o,
    input  logic           [            1:0]                          rs_free_i,
    output logic                                                      rs_commit_valid_o,
    input  logic                                                      rs_commit_ready_i,
    output jv_recon_info_t                                            rs_commit_o,
    output logic                                                      slice_bits_valid_o,
    output logic           [   RESULT_W-1:0]                          slice_bits_o,
    output logic                                                      ev_fallback_o,
    output logic                                                      ref_buf_o,
    output logic                                                      intra_req_o,
    output logic                                                      idle_o
);

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned OWN_BLOCKS = 2 * MB_BLOCKS;
  localparam int unsigned OWN_W = $clog2(OWN_BLOCKS + 1);
  localparam int unsigned ROWS_MB = MB_BLOCKS * 8;
  localparam int unsigned ROWS_W = $clog2(ROWS_MB + 1);
  localparam int unsigned COUNT_W = $clog2(MB_BLOCKS + 1);
  localparam logic [2:0] LAST_ROW = 3'd7;

  typedef enum logic [1:0] {
    FEED_NONE,
    FEED_INTRA,
    FEED_OWN
  } feed_owner_e;

  // last beat of a block
  function automatic logic [BEAT_W-1:0] block_end(logic [BLK_W-1:0] block);
    logic [BEAT_W-1:0] beat;
    unique case (block)
      3'd0, 3'd1: beat = BEAT_W'(7);
      3'd2, 3'd3: beat = BEAT_W'(15);
      3'd4: beat = BEAT_W'(19);
      default: beat = BEAT_W'(23);
    endcase
    return beat;
  endfunction

  // mb in its candidate phase
  logic busy_q;
  jv_job_t job_q;
  logic mcu_q;
  logic started_q;
  logic ready_q;
  logic take;
  logic hand;
  logic decide_ready;
  logic decide_free;
  logic side_ready;
  logic frame_link;
  logic decide_idle;
  logic mb_ready;
  logic drop_ready;
  logic drop_busy;

  // a dropped position bypasses the candidate phase and the decision
  assign frame_link = desc_i.mode == MODE_LINK;
  assign mb_ready = !busy_q && decide_free && side_ready && !drop_busy;
  assign job_ready_o = job_i.kind == JOB_DROP ? drop_ready : mb_ready;
  assign take = job_valid_i && job_i.kind != JOB_DROP && mb_ready;
  assign hand = busy_q && ready_q && decide_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      mcu_q  <= 1'b0;
    end else begin
      if (take) begin
        busy_q <= 1'b1;
        mcu_q  <= job_i.kind == JOB_MCU;
      end else if (hand) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      job_q <= job_i;
    end
  end

  // slice state, dropped positions and region checks
  logic slice_dflt;
  logic [MCU_W-1:0] slice_row;
  logic check_done;
  logic skip_ok;
  logic inter_ok;
  logic drop_commit_valid;
  jv_mcu_info_t drop_commit;
  logic drop_slice_end;
  logic drop_slice_coded;
  logic drop_idle;
  logic accept_intra;
  logic loss_intra;
  logic [MCU_W-1:0] left_x;
  logic left_ok;

  // the band answers a cycle after the column, so it is asked for the mb about to be held
  assign left_x = take ? job_i.mcu_x : job_q.mcu_x;

  jv_md_slice u_slice (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_i          (desc_i),
      .frame_begin_i   (frame_begin_i),
      .verdict_valid_i (verdict_valid_i),
      .verdict_reject_i(verdict_reject_i),
      .job_valid_i     (job_valid_i),
      .job_i           (job_i),
      .mb_take_i       (take),
      .path_idle_i     (!busy_q && decide_idle && side_ready),
      .drop_ready_o    (drop_ready),
      .drop_busy_o     (drop_busy),
      .huff_dflt_i     (huff_dflt_i),
      .slice_dflt_o    (slice_dflt),
      .slice_row_o     (slice_row),
      .check_done_o    (check_done),
      .skip_ok_o       (skip_ok),
      .inter_ok_o      (inter_ok),
      .recw_lost_i     (recw_lost_i),
      .pk_lost_i       (pk_lost_i),
      .accept_intra_i  (accept_intra),
      .loss_valid_i    (loss_valid_i),
      .loss_ready_o    (loss_ready_o),
      .loss_i          (loss_i),
      .loss_busy_o     (loss_busy_o),
      .loss_pending_o  (loss_pending_o),
      .loss_intra_o    (loss_intra),
      .lost_hdr_o      (lost_hdr_o),
      .resend_o        (resend_o),
      .band_o          (band_o),
      .left_map_o      (left_map_o),
      .ev_loss_err_o   (ev_loss_err_o),
      .ev_loss_intra_o (ev_loss_intra_o),
      .left_x_i        (left_x),
      .left_ok_o       (left_ok),
      .commit_valid_o  (drop_commit_valid),
      .commit_ready_i  (cs_commit_ready_i),
      .commit_o        (drop_commit),
      .slice_end_o     (drop_slice_end),
      .slice_coded_o   (drop_slice_coded),
      .idle_o          (drop_idle)
  );

  // code lengths of the slice's table set
  logic [1:0][DC_SYMS-1:0][CLEN_W-1:0] dflt_dc_len;
  logic [1:0][CLEN_W-1:0] dflt_eob_len;
  logic [1:0][CLEN_W-1:0] dflt_zrl_len;
  logic [1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len;
  logic [1:0][CLEN_W-1:0] eob_len;
  logic [1:0][CLEN_W-1:0] zrl_len;

  assign dc_len  = slice_dflt ? dflt_dc_len : dc_len_i;
  assign eob_len = slice_dflt ? dflt_eob_len : eob_len_i;
  assign zrl_len = slice_dflt ? dflt_zrl_len : zrl_len_i;

  // intra start
  logic mb_start;

  assign intra_mb_valid_o = busy_q && mcu_q && !started_q;
  assign mb_start = intra_mb_valid_o && intra_mb_ready_i;
  assign intra_mb_x_o = job_q.mcu_x;
  assign intra_mb_y_o = job_q.mcu_y;
  assign intra_mb_top_o = job_q.mcu_y != slice_row;
  assign intra_mb_left_o = job_q.mcu_x != '0 && left_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (take) begin
      started_q <= 1'b0;
    end else if (mb_start) begin
      started_q <= 1'b1;
    end
  end

  // record read
  logic [BEAT_W-1:0] read_beat_q;
  logic read;
  logic data_valid_q;
  logic [BEAT_W-1:0] data_beat_q;
  logic [BEAT_W:0] loaded_q;
  logic free_q;

  assign read = busy_q && mcu_q && read_beat_q != BEAT_W'(LINK_BEATS);
  assign slot_rd_en_o = read;
  assign slot_rd_slot_o = job_q.slot;
  assign slot_rd_beat_o = read_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q <= '0;
      data_valid_q <= 1'b0;
      data_beat_q <= '0;
      loaded_q <= '0;
      free_q <= 1'b0;
    end else begin
      data_valid_q <= read;
      free_q <= data_valid_q && data_beat_q == BEAT_W'(LINK_BEATS - 1);
      if (read) begin
        data_beat_q <= read_beat_q;
        read_beat_q <= read_beat_q + 1'b1;
      end
      if (data_valid_q) begin
        loaded_q <= loaded_q + 1'b1;
      end
      if (take) begin
        read_beat_q <= '0;
        loaded_q <= '0;
      end
    end
  end

  assign slot_free_o = free_q;
  assign slot_free_id_o = job_q.slot;

  // source beats to jv_intra
  logic [PART_BEAT_W:0] src_beat_q;
  logic src_send;
  logic [PART_BEAT_W-1:0] src_read_beat;
  logic [REC_DW-1:0] src_read_data;

  assign src_send = started_q && mcu_q && src_beat_q != (PART_BEAT_W + 1)'(PART_BEATS) &&
      loaded_q > (BEAT_W + 1)'(src_beat_q);
  assign src_read_beat = PART_BEAT_W'(src_beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_beat_q <= '0;
      intra_src_valid_o <= 1'b0;
    end else begin
      intra_src_valid_o <= src_send;
      if (take) begin
        src_beat_q <= '0;
      end else if (src_send) begin
        src_beat_q <= src_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (src_send) begin
      intra_src_beat_o <= src_read_beat;
    end
  end

  assign intra_src_data_o = src_read_data;

  // transform input, intra first
  feed_owner_e owner_q;
  logic [2:0] feed_row_q;
  logic [OWN_W-1:0] own_index_q;
  logic [BLK_W-1:0] own_block;
  logic own_inter;
  logic own_ready;
  logic [CREDIT_W-1:0] credits_q;
  logic credit_free;
  logic credit_done;
  logic credit_take;
  logic intra_row;
  logic own_row;
  logic own_start;
  logic [7:0][RESID_W-1:0] own_data;

  assign own_inter = own_index_q >= OWN_W'(MB_BLOCKS);
  assign own_block = own_inter ? BLK_W'(own_index_q - OWN_W'(MB_BLOCKS)) : BLK_W'(own_index_q);
  assign own_ready = busy_q && mcu_q && own_index_q != OWN_W'(OWN_BLOCKS) &&
      loaded_q > (BEAT_W + 1)'(block_end(
      own_block
  )) + (own_inter ? (BEAT_W + 1)'(PART_BEATS) : '0);
  assign credit_free = credits_q != CREDIT_W'(CREDITS);
  assign intra_res_ready_o = owner_q == FEED_INTRA || (owner_q == FEED_NONE && credit_free);
  assign intra_row = intra_res_valid_i && intra_res_ready_o;
  assign own_start = owner_q == FEED_NONE && !intra_res_valid_i && own_ready &&
      (credit_free || !own_inter);
  assign own_row = own_start || owner_q == FEED_OWN;
  assign credit_take = (owner_q == FEED_NONE && intra_row) || (own_start && own_inter);

  // the candidate stores read the next own row a cycle ahead, because their read is registered
  logic [2:0] next_row;
  logic [OWN_W-1:0] next_index;
  logic [BLK_W-1:0] next_block;
  logic next_inter;

  assign next_row = intra_row || own_row ? feed_row_q + 1'b1 : feed_row_q;

  always_comb begin
    next_index = own_index_q;
    if (own_row && feed_row_q == LAST_ROW) begin
      next_index = own_index_q + 1'b1;
    end
    if (take) begin
      next_index = '0;
    end
  end

  assign next_inter = next_index >= OWN_W'(MB_BLOCKS);
  assign next_block = next_inter ? BLK_W'(next_index - OWN_W'(MB_BLOCKS)) : BLK_W'(next_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= FEED_NONE;
      feed_row_q <= '0;
      own_index_q <= '0;
    end else begin
      feed_row_q  <= next_row;
      own_index_q <= next_index;
      if (intra_row || own_row) begin
        owner_q <= intra_row ? FEED_INTRA : FEED_OWN;
        if (feed_row_q == LAST_ROW) begin
          owner_q <= FEED_NONE;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else if (credit_take != credit_done) begin
      credits_q <= credit_done ? credits_q - 1'b1 : credits_q + 1'b1;
    end
  end

  logic row_valid_q;
  logic [7:0][RESID_W-1:0] row_data_q;
  jv_xfm_tag_t row_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= intra_row || own_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (intra_row) begin
      row_data_q <= intra_res_row_i;
      row_tag_q  <= intra_res_tag_i;
    end else if (own_row) begin
      row_data_q <= own_data;
      row_tag_q <= '{
          block: own_block,
          chroma: own_block >= BLK_W'(LUMA_BLOCKS),
          last_block: own_block == BLK_W'(MB_BLOCKS - 1),
          inverse: own_inter,
          cand: own_inter ? CAND_INTER : CAND_FALLBACK
      };
    end
  end

  assign xfm_in_valid_o = row_valid_q;
  assign xfm_in_row_o   = row_data_q;
  assign xfm_in_tag_o   = row_tag_q;

  // link transform output
  logic link_col;
  logic count_col;
  logic dc_valid;

  assign link_col  = xfm_out_valid_i && xfm_out_tag_i.cand != CAND_JPEG;
  assign count_col = link_col && xfm_out_tag_i.cand != CAND_FALLBACK;
  assign dc_valid  = link_col && xfm_out_tag_i.cand == CAND_FALLBACK && xfm_out_u_i == '0;

  // inter and intra block bits
  logic [LEN_LANES-1:0] count_rd_valid;
  jv_table_e [LEN_LANES-1:0] count_rd_table;
  logic [LEN_LANES-1:0][SYM_W-1:0] count_rd_symbol;
  logic bits_valid;
  jv_cand_e bits_cand;
  logic [MCU_BITS_W-1:0] bits;
  logic bits_busy;

  jv_md_bits #(
      .DEPTH(CREDITS)
  ) u_bits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .col_valid_i    (count_col),
      .col_i          (xfm_out_col_i),
      .col_u_i        (xfm_out_u_i),
      .col_tag_i      (xfm_out_tag_i),
      .len_rd_valid_o (count_rd_valid),
      .len_rd_table_o (count_rd_table),
      .len_rd_symbol_o(count_rd_symbol),
      .len_rd_len_i   (len_rd_len_i),
      .dc_len_i       (dc_len),
      .eob_len_i      (eob_len),
      .zrl_len_i      (zrl_len),
      .block_done_o   (credit_done),
      .res_valid_o    (bits_valid),
      .res_cand_o     (bits_cand),
      .res_bits_o     (bits),
      .busy_o         (bits_busy)
  );

  // fallback block bits
  logic [SIZE_W-1:0] dc_size;
  logic dc_chroma;
  logic [MCU_BITS_W-1:0] dc_block_bits;

  assign dc_size = value_size(DIFF_W'($signed(xfm_out_col_i[0])));
  assign dc_chroma = xfm_out_tag_i.chroma;
  assign dc_block_bits = MCU_BITS_W'(dc_len[dc_chroma][dc_size]) + MCU_BITS_W'(dc_size) +
      MCU_BITS_W'(eob_len[dc_chroma]);

  // candidate buffers and distortions
  logic inter_row;
  logic fallback_done;
  logic [MB_BLOCKS-1:0][COEF_W-1:0] fallback_dc;
  logic [3:0][SSD_W-1:0] ssd;
  logic cand_busy;
  logic out_valid;
  logic [PART_BEAT_W-1:0] out_beat;
  jv_mb_type_e out_type;
  logic [REC_DW-1:0] out_data;

  jv_md_cand u_cand (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (take),
      .fetch_valid_i  (read),
      .fetch_beat_i   (read_beat_q),
      .in_valid_i     (data_valid_q),
      .in_beat_i      (data_beat_q),
      .in_data_i      (slot_rd_data_i),
      .row_read_i     (busy_q && mcu_q),
      .row_block_i    (next_block),
      .row_y_i        (next_row),
      .row_inter_i    (next_inter),
      .row_o          (own_data),
      .src_read_i     (src_send),
      .src_beat_i     (src_read_beat),
      .src_data_o     (src_read_data),
      .inv_valid_i    (xfm_inv_valid_i),
      .inv_row_i      (xfm_inv_row_i),
      .inv_y_i        (xfm_inv_y_i),
      .inv_tag_i      (xfm_inv_tag_i),
      .rec_valid_i    (intra_rec_valid_i),
      .rec_row_i      (intra_rec_row_i),
      .rec_y_i        (intra_rec_y_i),
      .rec_block_i    (intra_rec_block_i),
      .dc_valid_i     (dc_valid),
      .dc_block_i     (xfm_out_tag_i.block),
      .dc_i           (xfm_out_col_i[0]),
      .qt_dc_i        (qt_dc_i),
      .inter_row_o    (inter_row),
      .fallback_done_o(fallback_done),
      .fallback_dc_o  (fallback_dc),
      .ssd_o          (ssd),
      .busy_o         (cand_busy),
      .out_read_i     (out_valid),
      .out_beat_i     (out_beat),
      .out_type_i     (out_type),
      .out_data_o     (out_data)
  );

  // candidate totals of the mb
  logic [MCU_BITS_W-1:0] inter_bits_q;
  logic [MCU_BITS_W-1:0] intra_bits_q;
  logic [MCU_BITS_W-1:0] fallback_bits_q;
  logic [COUNT_W-1:0] inter_blocks_q;
  logic [COUNT_W-1:0] intra_blocks_q;
  logic [COUNT_W-1:0] fallback_blocks_q;
  logic [ROWS_W-1:0] inter_rows_q;
  logic intra_done_q;
  jv_intra_mode_e [LUMA_BLOCKS-1:0] modes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inter_bits_q <= '0;
      intra_bits_q <= '0;
      fallback_bits_q <= '0;
      inter_blocks_q <= '0;
      intra_blocks_q <= '0;
      fallback_blocks_q <= '0;
      inter_rows_q <= '0;
      intra_done_q <= 1'b0;
      modes_q <= '{default: IM_DC};
    end else if (take) begin
      inter_bits_q <= '0;
      intra_bits_q <= '0;
      fallback_bits_q <= '0;
      inter_blocks_q <= '0;
      intra_blocks_q <= '0;
      fallback_blocks_q <= '0;
      inter_rows_q <= '0;
      intra_done_q <= 1'b0;
      modes_q <= '{default: IM_DC};
    end else begin
      if (bits_valid && bits_cand == CAND_INTER) begin
        inter_bits_q   <= inter_bits_q + bits;
        inter_blocks_q <= inter_blocks_q + 1'b1;
      end
      if (bits_valid && bits_cand == CAND_INTRA) begin
        intra_bits_q   <= intra_bits_q + bits;
        intra_blocks_q <= intra_blocks_q + 1'b1;
      end
      if (dc_valid) begin
        fallback_bits_q <= fallback_bits_q + dc_block_bits;
      end
      if (fallback_done) begin
        fallback_blocks_q <= fallback_blocks_q + 1'b1;
      end
      if (inter_row) begin
        inter_rows_q <= inter_rows_q + 1'b1;
      end
      if (intra_done_i) begin
        intra_done_q <= 1'b1;
      end
      if (intra_mode_valid_i) begin
        modes_q[intra_mode_block_i] <= intra_mode_i;
      end
    end
  end

  // candidates complete
  logic complete;

  assign complete = loaded_q == (BEAT_W + 1)'(LINK_BEATS) &&
      src_beat_q == (PART_BEAT_W + 1)'(PART_BEATS) && own_index_q == OWN_W'(OWN_BLOCKS) &&
      inter_blocks_q == COUNT_W'(MB_BLOCKS) && intra_blocks_q == COUNT_W'(MB_BLOCKS) &&
      fallback_blocks_q == COUNT_W'(MB_BLOCKS) && inter_rows_q == ROWS_W'(ROWS_MB) &&
      intra_done_q && !cand_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= busy_q && !hand && (job_q.kind == JOB_ABORT || (started_q && complete &&
          check_done));
    end
  end

  // cost, guard, decision and write-out
  logic [LEN_LANES-1:0] side_rd_valid;
  logic [LEN_LANES-1:0] side_rd_dflt;
  jv_table_e [LEN_LANES-1:0] side_rd_table;
  logic [LEN_LANES-1:0][SYM_W-1:0] side_rd_symbol;
  logic decide_commit_valid;
  jv_mcu_info_t decide_commit;
  logic decide_slice_valid;
  logic [RESULT_W-1:0] decide_slice_bits;

  jv_md_decide u_decide (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .frame_begin_i     (frame_begin_i),
      .verdict_valid_i   (verdict_valid_i),
      .verdict_reject_i  (verdict_reject_i),
      .abort_i           (pk_abort_i),
      .loss_intra_i      (loss_intra),
      .accept_intra_o    (accept_intra),
      .side_ready_o      (side_ready),
      .len_rd_valid_o    (side_rd_valid),
      .len_rd_dflt_o     (side_rd_dflt),
      .len_rd_table_o    (side_rd_table),
      .len_rd_symbol_o   (side_rd_symbol),
      .len_rd_len_i      (len_rd_len_i),
      .fb_current_i      (fb_current_i),
      .fb_default_i      (fb_default_i),
      .dflt_dc_len_o     (dflt_dc_len),
      .dflt_eob_len_o    (dflt_eob_len),
      .dflt_zrl_len_o    (dflt_zrl_len),
      .cand_valid_i      (busy_q && ready_q),
      .cand_ready_o      (decide_ready),
      .cand_job_i        (job_q),
      .cand_dflt_i       (slice_dflt),
      .cand_skip_ok_i    (skip_ok),
      .cand_inter_ok_i   (inter_ok),
      .cand_inter_bits_i (inter_bits_q),
      .cand_intra_bits_i (intra_bits_q),
      .cand_fb_bits_i    (fallback_bits_q),
      .cand_ssd_i        (ssd),
      .cand_modes_i      (modes_q),
      .cand_fb_dc_i      (fallback_dc),
      .free_o            (decide_free),
      .xfm_out_valid_i   (count_col),
      .xfm_out_col_i     (xfm_out_col_i),
      .xfm_out_u_i       (xfm_out_u_i),
      .xfm_out_tag_i     (xfm_out_tag_i),
      .out_valid_o       (out_valid),
      .out_beat_o        (out_beat),
      .out_type_o        (out_type),
      .out_data_i        (out_data),
      .cs_wr_en_o        (cs_wr_en_o),
      .cs_wr_slot_o      (cs_wr_slot_o),
      .cs_wr_block_o     (cs_wr_block_o),
      .cs_wr_u_o         (cs_wr_u_o),
      .cs_wr_col_o       (cs_wr_col_o),
      .cs_free_i         (cs_free_i),
      .cs_slot_i         (cs_slot_i),
      .cs_claim_o        (cs_claim_o),
      .cs_commit_valid_o (decide_commit_valid),
      .cs_commit_ready_i (cs_commit_ready_i),
      .cs_commit_o       (decide_commit),
      .rs_wr_en_o        (rs_wr_en_o),
      .rs_wr_slot_o      (rs_wr_slot_o),
      .rs_wr_beat_o      (rs_wr_beat_o),
      .rs_wr_data_o      (rs_wr_data_o),
      .rs_free_i         (rs_free_i),
      .rs_commit_valid_o (rs_commit_valid_o),
      .rs_commit_ready_i (rs_commit_ready_i),
      .rs_commit_o       (rs_commit_o),
      .cm_valid_o        (intra_cm_valid_o),
      .cm_beat_o         (intra_cm_beat_o),
      .cm_data_o         (intra_cm_data_o),
      .slice_bits_valid_o(decide_slice_valid),
      .slice_bits_o      (decide_slice_bits),
      .ev_fallback_o     (ev_fallback_o),
      .ref_buf_o         (ref_buf_o),
      .intra_req_o       (intra_req_o),
      .idle_o            (decide_idle)
  );

  // commits of decided and of dropped mbs never wait at once
  assign cs_commit_valid_o = decide_commit_valid || drop_commit_valid;
  assign cs_commit_o = drop_commit_valid ? drop_commit : decide_commit;

  // a slice that ended early reports the bits of its coded mbs
  assign slice_bits_valid_o = decide_slice_valid || drop_slice_end;
  assign slice_bits_o = drop_slice_end && !drop_slice_coded ? '0 : decide_slice_bits;

  // the side read at frame start and the bit counter never meet on the lanes
  assign len_rd_valid_o = side_rd_valid | count_rd_valid;
  assign len_rd_dflt_o = side_rd_valid != '0 ? side_rd_dflt : {LEN_LANES{slice_dflt}};
  assign len_rd_table_o = side_rd_valid != '0 ? side_rd_table : count_rd_table;
  assign len_rd_symbol_o = side_rd_valid != '0 ? side_rd_symbol : count_rd_symbol;

  assign idle_o = !busy_q && decide_idle && !bits_busy && drop_idle;

  // checks
  `JV_ASSERT_HS(job_hs_a, job_valid_i, job_ready_o, job_i)
  `JV_ASSERT_NEVER(lane_overlap_a, side_rd_valid != '0 && count_rd_valid != '0)
  `JV_ASSERT_NEVER(job_mode_a, take && !frame_link)
  `JV_ASSERT_NEVER(fill_job_a, take && job_i.kind == JOB_FILL)
  `JV_ASSERT_NEVER(credit_overrun_a, credit_take && !credit_done && !credit_free)
  `JV_ASSERT_NEVER(credit_underrun_a, credit_done && credits_q == '0)
  `JV_ASSERT_NEVER(intra_rows_a, owner_q == FEED_INTRA && own_row)
  `JV_ASSERT(own_read_a, own_row |-> $past(busy_q && mcu_q))
  `JV_ASSERT(intra_tag_a,
             intra_row |-> intra_res_tag_i.cand == CAND_INTRA && intra_res_tag_i.inverse)
  `JV_ASSERT_NEVER(
      block_overrun_a,
      inter_blocks_q > COUNT_W'(MB_BLOCKS) || intra_blocks_q > COUNT_W'(MB_BLOCKS) || inter_rows_q > ROWS_W'(ROWS_MB))
  `JV_ASSERT_NEVER(begin_busy_a, frame_begin_i && busy_q)
  `JV_ASSERT_NEVER(commit_overlap_a, decide_commit_valid && drop_commit_valid)
  `JV_ASSERT_NEVER(slice_end_overlap_a, decide_slice_valid && drop_slice_end)

  // the next mb starts while the chosen reconstruction is still read out, and must not reach it
  `JV_ASSERT_NEVER(
      recon_overwrite_a,
      out_valid && ((out_type == MB_SKIP && data_valid_q && data_beat_q >= BEAT_W'(2 * PART_BEATS)) || (out_type == MB_INTER && inter_row) || (out_type == MB_INTRA && intra_rec_valid_i) || (out_type == MB_FALLBACK && dc_valid)))
  `JV_ASSERT_KNOWN(job_ready_known_a, job_ready_o)

endmodule

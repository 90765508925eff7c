`include "jv_assert.svh"

module jv_md
  import jv_pkg::*;
  import jv_sym_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  jv_desc_t                                 desc_i,
    input  logic                                     frame_begin_i,
    output logic                                     verdict_valid_o,
    output logic                                     verdict_reject_o,
    input  logic                                     job_valid_i,
    output logic                                     job_ready_o,
    input  jv_job_t                                  job_i,
    output logic                                     slot_rd_en_o,
    output logic                                     slot_rd_slot_o,
    output logic         [   BEAT_W-1:0]             slot_rd_beat_o,
    input  logic         [   REC_DW-1:0]             slot_rd_data_i,
    output logic                                     slot_free_o,
    output logic                                     slot_free_id_o,
    output logic                                     xfm_in_valid_o,
    output logic         [          7:0][ PIX_W-1:0] xfm_in_row_o,
    output jv_xfm_tag_t                              xfm_in_tag_o,
    input  logic                                     xfm_out_valid_i,
    input  logic         [          7:0][COEF_W-1:0] xfm_out_col_i,
    input  logic         [          2:0]             xfm_out_u_i,
    input  jv_xfm_tag_t                              xfm_out_tag_i,
    output logic         [LEN_LANES-1:0]             len_rd_valid_o,
    output logic         [LEN_LANES-1:0]             len_rd_dflt_o,
    output jv_table_e    [LEN_LANES-1:0]             len_rd_table_o,
    output logic         [LEN_LANES-1:0][ SYM_W-1:0] len_rd_symbol_o,
    input  logic         [LEN_LANES-1:0][CLEN_W-1:0] len_rd_len_i,
    input  logic                                     pk_mcu_done_i,
    input  logic         [ BUDGET_W-1:0]             pk_data_bits_i,
    output logic                                     cs_wr_en_o,
    output logic                                     cs_wr_slot_o,
    output logic         [    BLK_W-1:0]             cs_wr_block_o,
    output logic         [          2:0]             cs_wr_u_o,
    output logic         [          7:0][COEF_W-1:0] cs_wr_col_o,
    input  logic         [          1:0]             cs_free_i,
    output logic                                     cs_commit_valid_o,
    input  logic                                     cs_commit_ready_i,
    output jv_mcu_info_t                             cs_commit_o,
    output logic                                     md_idle_o,
    output logic                                     slice_bits_valid_o,
    output logic         [ RESULT_W-1:0]             slice_bits_o,
    output logic                                     fb_bound_valid_o,
    output logic         [ RESULT_W-1:0]             fb_bound_o,
    output logic                                     ev_reject_o,
    output logic                                     ev_fallback_o
);

  // count buffer entries, enough to keep the counter busy behind a 20-cycle transform
  localparam int unsigned COUNT_DEPTH = 4;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned JOB_W = $bits(jv_job_t);

  // slot claim, every job takes the next coefficient slot in turn
  logic [1:0] owned_q;
  logic claim_slot_q;
  logic frame_ok;
  logic feed_busy;
  logic take;
  logic queue_ready;
  logic rx_ready;
  logic commit;

  assign job_ready_o = frame_ok && !feed_busy && queue_ready && rx_ready &&
      cs_free_i[claim_slot_q] && !owned_q[claim_slot_q];
  assign take = job_valid_i && job_ready_o;
  assign commit = cs_commit_valid_o && cs_commit_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      claim_slot_q <= 1'b0;
    end else begin
      if (take) begin
        owned_q[claim_slot_q] <= 1'b1;
        claim_slot_q <= !claim_slot_q;
      end
      if (commit) begin
        owned_q[cs_commit_o.slot] <= 1'b0;
      end
    end
  end

  assign md_idle_o = owned_q == '0;

  // record read and transform input
  logic block_done;

  jv_md_feed #(
      .CREDITS(COUNT_DEPTH)
  ) u_feed (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chroma_i      (desc_i.chroma),
      .start_i       (take && job_i.kind == JOB_MCU),
      .start_slot_i  (job_i.slot),
      .busy_o        (feed_busy),
      .slot_rd_en_o  (slot_rd_en_o),
      .slot_rd_slot_o(slot_rd_slot_o),
      .slot_rd_beat_o(slot_rd_beat_o),
      .slot_rd_data_i(slot_rd_data_i),
      .slot_free_o   (slot_free_o),
      .slot_free_id_o(slot_free_id_o),
      .xfm_in_valid_o(xfm_in_valid_o),
      .xfm_in_row_o  (xfm_in_row_o),
      .xfm_in_tag_o  (xfm_in_tag_o),
      .block_done_i  (block_done)
  );

  // coefficient slot of each mcu in the transform
  logic rx_slot_valid;
  logic rx_slot;
  logic rx_done;
  logic [1:0] rx_count;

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
      .xfm_out_valid_i(xfm_out_valid_i),
      .xfm_out_col_i  (xfm_out_col_i),
      .xfm_out_u_i    (xfm_out_u_i),
      .xfm_out_tag_i  (xfm_out_tag_i),
      .rx_slot_valid_i(rx_slot_valid),
      .rx_slot_i      (rx_slot),
      .rx_done_o      (rx_done),
      .cs_wr_en_o     (cs_wr_en_o),
      .cs_wr_slot_o   (cs_wr_slot_o),
      .cs_wr_block_o  (cs_wr_block_o),
      .cs_wr_u_o      (cs_wr_u_o),
      .cs_wr_col_o    (cs_wr_col_o),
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

  jv_md_guard u_guard (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .frame_begin_i     (frame_begin_i),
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
      .res_valid_i       (result_valid),
      .res_ready_o       (result_ready),
      .res_job_i         (result_job),
      .res_coded_i       (result_coded),
      .res_fallback_i    (result_fallback),
      .pk_mcu_done_i     (pk_mcu_done_i),
      .pk_data_bits_i    (pk_data_bits_i),
      .cs_commit_valid_o (cs_commit_valid_o),
      .cs_commit_ready_i (cs_commit_ready_i),
      .cs_commit_o       (cs_commit_o),
      .slice_bits_valid_o(slice_bits_valid_o),
      .slice_bits_o      (slice_bits_o),
      .ev_reject_o       (ev_reject_o),
      .ev_fallback_o     (ev_fallback_o),
      .busy_o            (guard_busy)
  );

  // length lanes, the check owns them from frame start until its verdict
  assign len_rd_valid_o  = lanes_active ? check_rd_valid : count_rd_valid;
  assign len_rd_dflt_o   = lanes_active ? check_rd_dflt : '0;
  assign len_rd_table_o  = lanes_active ? check_rd_table : count_rd_table;
  assign len_rd_symbol_o = lanes_active ? check_rd_symbol : count_rd_symbol;

  // checks
  `JV_ASSERT_HS(job_hs_a, job_valid_i, job_ready_o, job_i)
  `JV_ASSERT_NEVER(lane_overlap_a, lanes_active && count_rd_valid != '0)
  `JV_ASSERT(owned_jobs_a, $countones(owned_q) == queue_count + result_valid + guard_busy)
  `JV_ASSERT(queue_owned_a, queue_count <= 2'($countones(owned_q)))
  `JV_ASSERT(rx_queued_a, rx_count <= queue_count)
  `JV_ASSERT_NEVER(commit_unowned_a, commit && !owned_q[cs_commit_o.slot])
  `JV_ASSERT_NEVER(write_unowned_a, cs_wr_en_o && !owned_q[cs_wr_slot_o])
  `JV_ASSERT_NEVER(write_busy_slot_a, cs_wr_en_o && !cs_free_i[cs_wr_slot_o])
  `JV_ASSERT_NEVER(idle_work_a, md_idle_o && (feed_busy || count_busy || guard_busy || head_valid))
  `JV_ASSERT_NEVER(begin_busy_a, frame_begin_i && !md_idle_o)
  `JV_ASSERT_KNOWN(commit_valid_known_a, cs_commit_valid_o)
  `JV_ASSERT_KNOWN(job_ready_known_a, job_ready_o)

endmodule

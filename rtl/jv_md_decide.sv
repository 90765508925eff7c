`include "jv_assert.svh"

module jv_md_decide
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    localparam int unsigned MB_TYPES = 4,
    localparam int unsigned SETS = 2
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared descriptor also carries fields for other units
    input  jv_desc_t                                                  desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                      frame_begin_i,
    input  logic                                                      verdict_valid_i,
    input  logic                                                      verdict_reject_i,
    input  logic                                                      abort_i,
    input  logic                                                      loss_intra_i,
    output logic                                                      accept_intra_o,
    output logic                                                      side_ready_o,
    output logic           [  LEN_LANES-1:0]                          len_rd_valid_o,
    output logic           [  LEN_LANES-1:0]                          len_rd_dflt_o,
    output jv_table_e      [  LEN_LANES-1:0]                          len_rd_table_o,
    output logic           [  LEN_LANES-1:0][  SYM_W-1:0]             len_rd_symbol_o,
    input  logic           [  LEN_LANES-1:0][ CLEN_W-1:0]             len_rd_len_i,
    input  logic           [   BUDGET_W-1:0]                          fb_current_i,
    input  logic           [   BUDGET_W-1:0]                          fb_default_i,
    output logic           [            1:0][DC_SYMS-1:0][CLEN_W-1:0] dflt_dc_len_o,
    output logic           [            1:0][ CLEN_W-1:0]             dflt_eob_len_o,
    output logic           [            1:0][ CLEN_W-1:0]             dflt_zrl_len_o,
    input  logic                                                      cand_valid_i,
    output logic                                                      cand_ready_o,
    input  jv_job_t                                                   cand_job_i,
    input  logic                                                      cand_dflt_i,
    input  logic                                                      cand_skip_ok_i,
    input  logic                                                      cand_inter_ok_i,
    input  logic           [ MCU_BITS_W-1:0]                          cand_inter_bits_i,
    input  logic           [ MCU_BITS_W-1:0]                          cand_intra_bits_i,
    input  logic           [ MCU_BITS_W-1:0]                          cand_fb_bits_i,
    input  logic           [   MB_TYPES-1:0][  SSD_W-1:0]             cand_ssd_i,
    input  jv_intra_mode_e [LUMA_BLOCKS-1:0]                          cand_modes_i,
    input  logic           [  MB_BLOCKS-1:0][ COEF_W-1:0]             cand_fb_dc_i,
    output logic                                                      free_o,
    input  logic                                                      xfm_out_valid_i,
    input  logic           [            7:0][ COEF_W-1:0]             xfm_out_col_i,
    input  logic           [            2:0]                          xfm_out_u_i,
    // verilator lint_off UNUSEDSIGNAL
    // a column's block and candidate address the coefficient buffers
    input  jv_xfm_tag_t                                               xfm_out_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                      out_valid_o,
    output logic           [PART_BEAT_W-1:0]                          out_beat_o,
    output jv_mb_type_e                                               out_type_o,
    input  logic           [     REC_DW-1:0]                          out_data_i,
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
    output logic                                                      cm_valid_o,
    output logic           [PART_BEAT_W-1:0]                          cm_beat_o,
    output logic           [     REC_DW-1:0]                          cm_data_o,
    output logic                                                      slice_bits_valid_o,
    output logic           [   RESULT_W-1:0]                          slice_bits_o,
    output logic                                                      ev_fallback_o,
    output logic                                                      ref_buf_o,
    output logic                                                      intra_req_o,
    output logic                                                      idle_o
);

  // vector categories reach 11 for a vector beyond the ranges, whose inter candidate is not taken
  localparam int unsigned SIDE_USED = int'(SIDE_MVD_BASE) + MVD_W + 2;
  localparam int unsigned SIDE_W = $clog2(SIDE_USED);
  localparam int unsigned WIDE_W = 36;
  localparam int unsigned COUNT_W = MCU_IDX_W;
  localparam int unsigned J_W = COST_W + 2;
  localparam int unsigned MV_RANGE_W = MVD_W + 1;
  localparam int unsigned COLS = MB_BLOCKS * 8;
  localparam int unsigned COL_W = $clog2(COLS);
  // the last column leaves two cycles after its read
  localparam int unsigned WRITE_END = COLS + 1;
  localparam int unsigned WRITE_W = $clog2(WRITE_END + 1);
  localparam int unsigned COL_BITS = 8 * COEF_W;

  typedef enum logic [3:0] {
    D_IDLE,
    D_SLICE_ROWS,
    D_SLICE_COUNT,
    D_SLICE_BOUND,
    D_SIDE,
    D_CAT,
    D_BITS,
    D_COST,
    D_TEST,
    D_PICK,
    D_CHOOSE,
    D_UPDATE,
    D_WAIT,
    D_WRITE,
    D_COMMIT
  } decide_state_e;

  // frame state and side lengths of both sets
  logic abort_commit;
  logic side_ready;
  logic [SETS-1:0][SIDE_USED-1:0][CLEN_W-1:0] side_len_sets;
  logic [SIDE_USED-1:0][CLEN_W-1:0] side_len_q;
  // verilator lint_off UNUSEDSIGNAL
  // the fill cost of the default set serves no link job
  logic [MCU_BITS_W-1:0] dflt_fill_bits;
  // verilator lint_on UNUSEDSIGNAL
  logic intra_frame_q;
  logic frame_buf_q;
  logic side_busy;

  jv_md_frame u_frame (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_i          (desc_i),
      .frame_begin_i   (frame_begin_i),
      .verdict_valid_i (verdict_valid_i),
      .verdict_reject_i(verdict_reject_i),
      .abort_i         (abort_commit || abort_i),
      .loss_intra_i    (loss_intra_i),
      .len_rd_valid_o  (len_rd_valid_o),
      .len_rd_dflt_o   (len_rd_dflt_o),
      .len_rd_table_o  (len_rd_table_o),
      .len_rd_symbol_o (len_rd_symbol_o),
      .len_rd_len_i    (len_rd_len_i),
      .side_ready_o    (side_ready),
      .side_len_o      (side_len_sets),
      .dflt_dc_len_o   (dflt_dc_len_o),
      .dflt_eob_len_o  (dflt_eob_len_o),
      .dflt_zrl_len_o  (dflt_zrl_len_o),
      .dflt_fill_bits_o(dflt_fill_bits),
      .intra_frame_o   (intra_frame_q),
      .accept_intra_o  (accept_intra_o),
      .frame_buf_o     (frame_buf_q),
      .ref_buf_o       (ref_buf_o),
      .intra_req_o     (intra_req_o),
      .busy_o          (side_busy)
  );

  assign side_ready_o = side_ready;

  // code length of a side symbol
  function automatic logic [CLEN_W-1:0] side_len(logic [SIDE_USED-1:0][CLEN_W-1:0] lengths,
                                                 logic [SIDE_W-1:0] symbol);
    return lengths[symbol];
  endfunction

  // the mb under decision
  decide_state_e state_q;
  // verilator lint_off UNUSEDSIGNAL
  // the job also carries fields of the record path
  jv_job_t job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic dflt_q;
  logic skip_ok_q;
  logic inter_ok_q;
  logic [MCU_BITS_W-1:0] inter_blocks_q;
  logic [MCU_BITS_W-1:0] intra_blocks_q;
  logic [MCU_BITS_W-1:0] fb_blocks_q;
  logic [MB_TYPES-1:0][SSD_W-1:0] ssd_q;
  jv_intra_mode_e [LUMA_BLOCKS-1:0] modes_q;
  logic [MB_BLOCKS-1:0][COEF_W-1:0] fb_dc_q;
  logic accept;

  assign cand_ready_o = state_q == D_IDLE;
  assign accept = cand_valid_i && cand_ready_o;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q <= cand_job_i;
      dflt_q <= cand_dflt_i;
      skip_ok_q <= cand_skip_ok_i;
      inter_ok_q <= cand_inter_ok_i;
      inter_blocks_q <= cand_inter_bits_i;
      intra_blocks_q <= cand_intra_bits_i;
      fb_blocks_q <= cand_fb_bits_i;
      ssd_q <= cand_ssd_i;
      modes_q <= cand_modes_i;
      fb_dc_q <= cand_fb_dc_i;
    end
  end

  // slice budget and n F
  logic [  MCU_W-1:0] rows_q;
  logic [COUNT_W-1:0] count_q;
  logic [ WIDE_W-1:0] budget_q;
  logic [ WIDE_W-1:0] left_q;
  logic [ WIDE_W-1:0] used_q;
  logic [ WIDE_W-1:0] rest_q;
  logic [ WIDE_W-1:0] base_q;
  logic [ WIDE_W-1:0] fb;

  // the slice's set chooses its bound and its side code lengths
  assign fb = WIDE_W'(dflt_q ? fb_default_i : fb_current_i);
  assign side_len_q = side_len_sets[dflt_q];

  always_ff @(posedge clk_i) begin
    if (state_q == D_SLICE_ROWS) begin
      rows_q <= desc_i.mcu_rows - job_q.mcu_y < desc_i.rows_per_slice ?
          desc_i.mcu_rows - job_q.mcu_y : desc_i.rows_per_slice;
    end
    if (state_q == D_SLICE_COUNT) begin
      count_q  <= COUNT_W'(rows_q) * COUNT_W'(desc_i.mcu_cols);
      budget_q <= WIDE_W'(desc_i.budget) - WIDE_W'(LINK_OVERHEAD_BITS);
    end
    if (state_q == D_SIDE) begin
      rest_q <= left_q - fb;
    end
    if (state_q == D_CAT) begin
      base_q <= used_q + rest_q;
    end
  end

  // vector difference
  logic prev_inter_q;
  logic signed [MV_W-1:0] prev_mv_x_q;
  logic signed [MV_W-1:0] prev_mv_y_q;
  logic signed [MV_W-1:0] pred_x;
  logic signed [MV_W-1:0] pred_y;
  logic signed [MV_RANGE_W-1:0] mvd_x_q;
  logic signed [MV_RANGE_W-1:0] mvd_y_q;
  logic in_range_q;
  logic [MV_W-1:0] mag_x;
  logic [MV_W-1:0] mag_y;

  assign pred_x = prev_inter_q && job_q.mcu_x != '0 ? prev_mv_x_q : '0;
  assign pred_y = prev_inter_q && job_q.mcu_x != '0 ? prev_mv_y_q : '0;
  assign mag_x  = job_q.mv_x < 0 ? MV_W'(-job_q.mv_x) : MV_W'(job_q.mv_x);
  assign mag_y  = job_q.mv_y < 0 ? MV_W'(-job_q.mv_y) : MV_W'(job_q.mv_y);

  always_ff @(posedge clk_i) begin
    if (state_q == D_SIDE) begin
      mvd_x_q <= MV_RANGE_W'(job_q.mv_x - pred_x);
      mvd_y_q <= MV_RANGE_W'(job_q.mv_y - pred_y);
      in_range_q <= mag_x <= MV_W'(desc_i.hrange) && mag_y <= MV_W'(desc_i.vrange);
    end
  end

  // candidate bits
  logic [SIZE_W-1:0] cat_x;
  logic [SIZE_W-1:0] cat_y;
  logic [MCU_BITS_W-1:0] mode_bits;
  logic [MCU_BITS_W-1:0] vector_bits_q;
  logic [MCU_BITS_W-1:0] mode_bits_q;
  logic [MB_TYPES-1:0][MCU_BITS_W-1:0] bits_q;

  assign cat_x = value_size(DIFF_W'(mvd_x_q));
  assign cat_y = value_size(DIFF_W'(mvd_y_q));

  always_comb begin
    mode_bits = '0;
    for (int b = 0; b < LUMA_BLOCKS; b++) begin
      mode_bits = mode_bits +
          MCU_BITS_W'(side_len(side_len_q, SIDE_W'(SIDE_MODE_BASE + SYM_W'(modes_q[b]))));
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == D_CAT) begin
      vector_bits_q <= MCU_BITS_W'(side_len(
          side_len_q, SIDE_W'(SIDE_MVD_BASE + SYM_W'(cat_x))
      )) + MCU_BITS_W'(cat_x) + MCU_BITS_W'(side_len(
          side_len_q, SIDE_W'(SIDE_MVD_BASE + SYM_W'(cat_y))
      )) + MCU_BITS_W'(cat_y);
      mode_bits_q <= mode_bits;
    end
    if (state_q == D_BITS) begin
      bits_q[MB_SKIP] <= MCU_BITS_W'(side_len(
          side_len_q, SIDE_W'(SIDE_TYPE_BASE + SYM_W'(MB_SKIP))
      ));
      bits_q[MB_INTER] <= MCU_BITS_W'(side_len(
          side_len_q, SIDE_W'(SIDE_TYPE_BASE + SYM_W'(MB_INTER))
      )) + vector_bits_q + inter_blocks_q;
      bits_q[MB_INTRA] <= MCU_BITS_W'(side_len(
          side_len_q, SIDE_W'(SIDE_TYPE_BASE + SYM_W'(MB_INTRA))
      )) + mode_bits_q + intra_blocks_q;
      bits_q[MB_FALLBACK] <= MCU_BITS_W'(side_len(
          side_len_q, SIDE_W'(SIDE_TYPE_BASE + SYM_W'(MB_FALLBACK))
      )) + fb_blocks_q;
    end
  end

  // cost and guard sums
  logic [MB_TYPES-1:0][J_W-1:0] rate_q;
  logic [MB_TYPES-1:0][WIDE_W-1:0] need_q;
  logic [WIDE_W-1:0] forced_sum_q;
  logic [MB_TYPES-1:0][J_W-1:0] cost_q;
  logic [MB_TYPES-1:0] allowed_q;
  logic forced_q;

  always_ff @(posedge clk_i) begin
    if (state_q == D_COST) begin
      for (int c = 0; c < MB_TYPES; c++) begin
        rate_q[c] <= J_W'(desc_i.lambda) * J_W'(bits_q[c]);
        need_q[c] <= base_q + WIDE_W'(bits_q[c]);
      end
      forced_sum_q <= used_q + left_q;
    end
    if (state_q == D_TEST) begin
      for (int c = 0; c < MB_TYPES; c++) begin
        cost_q[c] <= (J_W'(ssd_q[c]) << COST_SSD_SHIFT) + rate_q[c];
        allowed_q[c] <= need_q[c] <= budget_q;
      end
      forced_q <= forced_sum_q > budget_q;
    end
  end

  // choice, ties to the smaller type
  logic [MB_INTRA:0] eligible;
  logic pair_low_valid_q;
  jv_mb_type_e pair_low_type_q;
  logic [J_W-1:0] pair_low_cost_q;
  jv_mb_type_e pair_high_type_q;
  logic [J_W-1:0] pair_high_cost_q;
  jv_mb_type_e choice;

  assign eligible[MB_SKIP] = !intra_frame_q && skip_ok_q && !forced_q && allowed_q[MB_SKIP];
  assign eligible[MB_INTER] = !intra_frame_q && inter_ok_q && in_range_q && !forced_q &&
      allowed_q[MB_INTER];
  assign eligible[MB_INTRA] = !forced_q && allowed_q[MB_INTRA];

  always_ff @(posedge clk_i) begin
    if (state_q == D_PICK) begin
      pair_low_valid_q <= eligible[MB_SKIP] || eligible[MB_INTER];
      if (eligible[MB_SKIP] && (!eligible[MB_INTER] || cost_q[MB_SKIP] <= cost_q[MB_INTER])) begin
        pair_low_type_q <= MB_SKIP;
        pair_low_cost_q <= cost_q[MB_SKIP];
      end else begin
        pair_low_type_q <= MB_INTER;
        pair_low_cost_q <= cost_q[MB_INTER];
      end
      if (eligible[MB_INTRA] && cost_q[MB_INTRA] <= cost_q[MB_FALLBACK]) begin
        pair_high_type_q <= MB_INTRA;
        pair_high_cost_q <= cost_q[MB_INTRA];
      end else begin
        pair_high_type_q <= MB_FALLBACK;
        pair_high_cost_q <= cost_q[MB_FALLBACK];
      end
    end
  end

  assign choice = pair_low_valid_q && pair_low_cost_q <= pair_high_cost_q ? pair_low_type_q
      : pair_high_type_q;

  // slice state
  jv_mb_type_e type_q;
  logic [MCU_BITS_W-1:0] chosen_bits_q;
  logic [RESULT_W-1:0] slice_bits_q;
  logic fallback_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_q <= MB_FALLBACK;
      chosen_bits_q <= '0;
      slice_bits_q <= '0;
      used_q <= '0;
      left_q <= '0;
      prev_inter_q <= 1'b0;
      prev_mv_x_q <= '0;
      prev_mv_y_q <= '0;
      fallback_event_q <= 1'b0;
    end else begin
      fallback_event_q <= 1'b0;
      if (state_q == D_SLICE_BOUND) begin
        used_q <= '0;
        slice_bits_q <= '0;
        left_q <= WIDE_W'(count_q) * fb;
      end
      if (state_q == D_CHOOSE) begin
        type_q <= choice;
        chosen_bits_q <= bits_q[choice];
      end
      if (state_q == D_UPDATE) begin
        used_q <= used_q + WIDE_W'(chosen_bits_q);
        slice_bits_q <= slice_bits_q + RESULT_W'(chosen_bits_q);
        left_q <= rest_q;
        prev_inter_q <= type_q == MB_INTER;
        prev_mv_x_q <= job_q.mv_x;
        prev_mv_y_q <= job_q.mv_y;
        fallback_event_q <= type_q == MB_FALLBACK && (forced_q || !allowed_q[MB_INTRA]);
      end
    end
  end

  // candidate coefficients
  logic [1:0] ram_wr;
  logic [COL_W-1:0] ram_wr_addr;
  logic ram_rd;
  logic [COL_W-1:0] ram_rd_addr;
  logic [1:0][COL_BITS-1:0] ram_rd_data;

  assign ram_wr[0]   = xfm_out_valid_i && xfm_out_tag_i.cand == CAND_INTER;
  assign ram_wr[1]   = xfm_out_valid_i && xfm_out_tag_i.cand == CAND_INTRA;
  assign ram_wr_addr = {xfm_out_tag_i.block, xfm_out_u_i};

  for (genvar r = 0; r < 2; r++) begin : g_coef
    jv_ram_1r1w #(
        .DEPTH(COLS),
        .WIDTH(COL_BITS)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_wr[r]),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(xfm_out_col_i),
        .rd_en_i  (ram_rd),
        .rd_addr_i(ram_rd_addr),
        .rd_data_o(ram_rd_data[r])
    );
  end

  // write-out
  logic slots_free;
  logic write_start;
  logic [WRITE_W-1:0] write_q;
  logic cs_slot_q;
  logic rs_slot_q;
  logic pending_q;
  logic abort_q;

  assign slots_free = cs_free_i[cs_slot_i] && (abort_q || rs_free_i[rs_slot_q]);
  assign write_start = state_q == D_WAIT && slots_free;
  assign cs_claim_o = write_start;
  assign ram_rd = state_q == D_WRITE && write_q < WRITE_W'(COLS);
  assign ram_rd_addr = COL_W'(write_q);
  // the chosen reconstruction is read a cycle ahead of its beat, because its stores have a
  // registered read
  logic out_next;

  assign out_next = state_q == D_WRITE && write_q < WRITE_W'(PART_BEATS - 1);
  assign out_valid_o = (write_start && !abort_q) || out_next;
  assign out_beat_o = out_next ? PART_BEAT_W'(write_q + 1'b1) : '0;
  assign out_type_o = type_q;

  logic col_valid_q;
  logic [COL_W-1:0] col_addr_q;
  logic beat_valid_q;
  logic [PART_BEAT_W-1:0] beat_q;
  logic [REC_DW-1:0] beat_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q  <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      col_valid_q  <= ram_rd;
      beat_valid_q <= state_q == D_WRITE && write_q < WRITE_W'(PART_BEATS);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_rd) begin
      col_addr_q <= ram_rd_addr;
    end
    if (state_q == D_WRITE && write_q < WRITE_W'(PART_BEATS)) begin
      beat_q <= PART_BEAT_W'(write_q);
      beat_data_q <= out_data_i;
    end
  end

  logic [7:0][COEF_W-1:0] flat_col;

  always_comb begin
    flat_col = '0;
    if (col_addr_q[2:0] == '0 && type_q == MB_FALLBACK) begin
      flat_col[0] = fb_dc_q[col_addr_q[COL_W-1:3]];
    end
  end

  logic wr_en_q;
  logic [COL_W-1:0] wr_addr_q;
  logic [7:0][COEF_W-1:0] wr_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= col_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_valid_q) begin
      wr_addr_q <= col_addr_q;
      wr_col_q  <= type_q == MB_INTER ? ram_rd_data[0] : type_q == MB_INTRA ? ram_rd_data[1]
          : flat_col;
    end
  end

  assign cs_wr_en_o = wr_en_q;
  assign cs_wr_slot_o = cs_slot_q;
  assign cs_wr_block_o = wr_addr_q[COL_W-1:3];
  assign cs_wr_u_o = wr_addr_q[2:0];
  assign cs_wr_col_o = wr_col_q;

  assign rs_wr_en_o = beat_valid_q;
  assign rs_wr_slot_o = rs_slot_q;
  assign rs_wr_beat_o = beat_q;
  assign rs_wr_data_o = beat_data_q;
  assign cm_valid_o = beat_valid_q;
  assign cm_beat_o = beat_q;
  assign cm_data_o = beat_data_q;

  // commits, offered for one cycle without waiting for ready, because both slots were free at
  // the claim and nothing else commits into them before this mb
  assign cs_commit_valid_o = state_q == D_COMMIT;
  assign rs_commit_valid_o = state_q == D_COMMIT && !abort_q;
  assign abort_commit = state_q == D_COMMIT && abort_q;

  always_comb begin
    cs_commit_o = '{
        kind: MCU_CODED,
        slot: cs_slot_q,
        mcu_y: job_q.mcu_y,
        dflt_set: dflt_q,
        first_in_slice: job_q.first_in_slice,
        first_in_row: job_q.mcu_x == '0,
        last_in_row: job_q.last_in_row,
        last_in_slice: job_q.last_in_slice,
        last_in_frame: job_q.last_in_frame,
        mb_type: type_q,
        mvd_x: type_q == MB_INTER ? MVD_W'(mvd_x_q) : '0,
        mvd_y: type_q == MB_INTER ? MVD_W'(mvd_y_q) : '0,
        modes: modes_q
    };
    if (abort_q) begin
      cs_commit_o.kind = MCU_ABORT;
    end else if (type_q == MB_FALLBACK) begin
      cs_commit_o.kind = MCU_FALLBACK;
    end
  end

  assign rs_commit_o = '{
          slot: rs_slot_q,
          buffer: frame_buf_q,
          mb_x: job_q.mcu_x,
          mb_y: job_q.mcu_y,
          last_in_frame: job_q.last_in_frame
      };

  // sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= D_IDLE;
      write_q   <= '0;
      cs_slot_q <= 1'b0;
      rs_slot_q <= 1'b0;
      pending_q <= 1'b0;
      abort_q   <= 1'b0;
    end else begin
      unique case (state_q)
        D_IDLE: begin
          if (accept) begin
            pending_q <= 1'b1;
            abort_q   <= cand_job_i.kind == JOB_ABORT;
            if (cand_job_i.kind == JOB_ABORT) begin
              state_q <= D_WAIT;
            end else if (cand_job_i.first_in_slice) begin
              state_q <= D_SLICE_ROWS;
            end else begin
              state_q <= D_SIDE;
            end
          end
        end
        D_SLICE_ROWS: state_q <= D_SLICE_COUNT;
        D_SLICE_COUNT: state_q <= D_SLICE_BOUND;
        D_SLICE_BOUND: state_q <= D_SIDE;
        D_SIDE: state_q <= D_CAT;
        D_CAT: state_q <= D_BITS;
        D_BITS: state_q <= D_COST;
        D_COST: state_q <= D_TEST;
        D_TEST: state_q <= D_PICK;
        D_PICK: state_q <= D_CHOOSE;
        D_CHOOSE: state_q <= D_UPDATE;
        D_UPDATE: state_q <= D_WAIT;
        D_WAIT: begin
          if (slots_free) begin
            cs_slot_q <= cs_slot_i;
            pending_q <= 1'b0;
            write_q   <= '0;
            state_q   <= abort_q ? D_COMMIT : D_WRITE;
          end
        end
        D_WRITE: begin
          write_q <= write_q + 1'b1;
          if (write_q == WRITE_W'(WRITE_END)) begin
            state_q <= D_COMMIT;
          end
        end
        D_COMMIT: begin
          if (!abort_q) begin
            rs_slot_q <= !rs_slot_q;
          end
          state_q <= D_IDLE;
        end
        default: state_q <= D_IDLE;
      endcase
    end
  end

  // slice end
  logic slice_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_done_q <= 1'b0;
    end else begin
      slice_done_q <= state_q == D_COMMIT && !abort_q && job_q.last_in_slice;
    end
  end

  assign slice_bits_valid_o = slice_done_q;
  assign slice_bits_o = slice_bits_q;
  assign ev_fallback_o = fallback_event_q;
  assign free_o = !pending_q;
  assign idle_o = state_q == D_IDLE && !side_busy;

  // checks
  `JV_ASSERT_NEVER(
      commit_wait_a,
      (cs_commit_valid_o && !cs_commit_ready_i) || (rs_commit_valid_o && !rs_commit_ready_i))
  `JV_ASSERT_HS(cand_hs_a, cand_valid_i, cand_ready_o, cand_job_i)
  `JV_ASSERT_NEVER(intra_frame_a,
                   state_q == D_WAIT && intra_frame_q && (type_q == MB_SKIP || type_q == MB_INTER))
  `JV_ASSERT_NEVER(forced_type_a, state_q == D_UPDATE && forced_q && type_q != MB_FALLBACK)
  `JV_ASSERT_NEVER(guard_a,
                   state_q == D_UPDATE && !forced_q && !allowed_q[type_q] && type_q != MB_FALLBACK)
  `JV_ASSERT_NEVER(budget_a, state_q == D_UPDATE && !forced_q && need_q[type_q] > budget_q)
  `JV_ASSERT_NEVER(range_a, state_q == D_UPDATE && type_q == MB_INTER && !in_range_q)
  `JV_ASSERT_NEVER(
      region_a,
      state_q == D_UPDATE && ((type_q == MB_SKIP && !skip_ok_q) || (type_q == MB_INTER && !inter_ok_q)))
  `JV_ASSERT_NEVER(drop_job_a, accept && cand_job_i.kind == JOB_DROP)
  `JV_ASSERT_NEVER(fill_job_a, accept && cand_job_i.kind == JOB_FILL)
  `JV_ASSERT_NEVER(write_busy_a, cs_wr_en_o && !cs_free_i[cs_wr_slot_o])
  `JV_ASSERT_NEVER(
      coef_overwrite_a,
      ram_rd && ram_wr_addr >= ram_rd_addr && ((type_q == MB_INTER && ram_wr[0]) || (type_q == MB_INTRA && ram_wr[1])))
  `JV_ASSERT_NEVER(side_unready_a, accept && cand_job_i.kind != JOB_ABORT && !side_ready)
  `JV_ASSERT_NEVER(begin_busy_a, frame_begin_i && state_q != D_IDLE)
  `JV_ASSERT_KNOWN(commit_valid_known_a, cs_commit_valid_o)

endmodule

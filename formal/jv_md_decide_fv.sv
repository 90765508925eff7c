`include "jv_fv.svh"

module jv_md_decide_fv
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    parameter int unsigned MAX_COLS = 3,
    parameter int unsigned MAX_ROWS = 3,
    localparam int unsigned SETS = 2,
    localparam int unsigned MB_TYPES = 4,
    localparam int unsigned SIDE_USED = int'(SIDE_MVD_BASE) + MVD_W + 2,
    localparam int unsigned SLICE_MAX = MAX_COLS * MAX_ROWS,
    localparam int unsigned SUM_W = 48,
    // six blocks of a DC category of 11 bits and 63 run/size codes of 26 bits
    localparam int unsigned BLOCK_BITS_MAX = MB_BLOCKS * (CODE_W + 11 + 63 * (CODE_W + 10)),
    localparam int unsigned PACKET_BITS = 128 + 7
) (
    input logic clk_i,
    input logic rst_ni,

    input jv_desc_t desc_i,
    input logic     frame_begin_i,
    input logic     verdict_valid_i,
    input logic     verdict_reject_i,
    input logic     abort_i,

    input logic [     SETS-1:0][SIDE_USED-1:0][ CLEN_W-1:0]             side_table_i,
    input logic [     SETS-1:0][          1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_table_i,
    input logic [     SETS-1:0][          1:0][ CLEN_W-1:0]             eob_table_i,
    input logic [     SETS-1:0][          1:0][ CLEN_W-1:0]             zrl_table_i,
    input logic [LEN_LANES-1:0][   CLEN_W-1:0]                          len_rd_len_i,
    input logic [ BUDGET_W-1:0]                                         fb_current_i,
    input logic [ BUDGET_W-1:0]                                         fb_default_i,

    input logic                                         cand_valid_i,
    input jv_job_t                                      cand_job_i,
    input logic                                         cand_dflt_i,
    input logic                                         cand_skip_ok_i,
    input logic                                         cand_inter_ok_i,
    input logic           [ MCU_BITS_W-1:0]             cand_inter_bits_i,
    input logic           [ MCU_BITS_W-1:0]             cand_intra_bits_i,
    input logic           [ MCU_BITS_W-1:0]             cand_fb_bits_i,
    input logic           [   MB_TYPES-1:0][ SSD_W-1:0] cand_ssd_i,
    input jv_intra_mode_e [LUMA_BLOCKS-1:0]             cand_modes_i,
    input logic           [  MB_BLOCKS-1:0][COEF_W-1:0] cand_fb_dc_i,

    input logic                                 xfm_out_valid_i,
    input logic        [       7:0][COEF_W-1:0] xfm_out_col_i,
    input logic        [       2:0]             xfm_out_u_i,
    input jv_xfm_tag_t                          xfm_out_tag_i,
    input logic        [REC_DW-1:0]             out_data_i,

    input logic [1:0] cs_free_i,
    input logic       cs_slot_i,
    input logic       cs_commit_ready_i,
    input logic [1:0] rs_free_i,
    input logic       rs_commit_ready_i
);

  // outputs checked by jv_md_decide_check, bound into the decision
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      side_ready;
  logic           [  LEN_LANES-1:0]                          len_rd_valid;
  logic           [  LEN_LANES-1:0]                          len_rd_dflt;
  jv_table_e      [  LEN_LANES-1:0]                          len_rd_table;
  logic           [  LEN_LANES-1:0][  SYM_W-1:0]             len_rd_symbol;
  logic           [            1:0][DC_SYMS-1:0][CLEN_W-1:0] dflt_dc_len;
  logic           [            1:0][ CLEN_W-1:0]             dflt_eob_len;
  logic           [            1:0][ CLEN_W-1:0]             dflt_zrl_len;
  logic                                                      cand_ready;
  logic                                                      free;
  logic                                                      out_valid;
  logic           [PART_BEAT_W-1:0]                          out_beat;
  jv_mb_type_e                                               out_type;
  logic                                                      cs_wr_en;
  logic                                                      cs_wr_slot;
  logic           [      BLK_W-1:0]                          cs_wr_block;
  logic           [            2:0]                          cs_wr_u;
  logic           [            7:0][ COEF_W-1:0]             cs_wr_col;
  logic                                                      cs_claim;
  logic                                                      commit_valid;
  jv_mcu_info_t                                              commit_info;
  logic                                                      rs_wr_en;
  logic                                                      rs_wr_slot;
  logic           [PART_BEAT_W-1:0]                          rs_wr_beat;
  logic           [     REC_DW-1:0]                          rs_wr_data;
  logic                                                      rs_commit_valid;
  jv_recon_info_t                                            rs_commit;
  logic                                                      cm_valid;
  logic           [PART_BEAT_W-1:0]                          cm_beat;
  logic           [     REC_DW-1:0]                          cm_data;
  logic                                                      slice_bits_valid;
  logic           [   RESULT_W-1:0]                          slice_bits;
  logic                                                      ev_fallback;
  logic                                                      ref_buf;
  logic                                                      intra_req;
  logic                                                      idle;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_md_decide u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .frame_begin_i     (frame_begin_i),
      .verdict_valid_i   (verdict_valid_i),
      .verdict_reject_i  (verdict_reject_i),
      .abort_i           (abort_i),
      .side_ready_o      (side_ready),
      .len_rd_valid_o    (len_rd_valid),
      .len_rd_dflt_o     (len_rd_dflt),
      .len_rd_table_o    (len_rd_table),
      .len_rd_symbol_o   (len_rd_symbol),
      .len_rd_len_i      (len_rd_len_i),
      .fb_current_i      (fb_current_i),
      .fb_default_i      (fb_default_i),
      .dflt_dc_len_o     (dflt_dc_len),
      .dflt_eob_len_o    (dflt_eob_len),
      .dflt_zrl_len_o    (dflt_zrl_len),
      .cand_valid_i      (cand_valid_i),
      .cand_ready_o      (cand_ready),
      .cand_job_i        (cand_job_i),
      .cand_dflt_i       (cand_dflt_i),
      .cand_skip_ok_i    (cand_skip_ok_i),
      .cand_inter_ok_i   (cand_inter_ok_i),
      .cand_inter_bits_i (cand_inter_bits_i),
      .cand_intra_bits_i (cand_intra_bits_i),
      .cand_fb_bits_i    (cand_fb_bits_i),
      .cand_ssd_i        (cand_ssd_i),
      .cand_modes_i      (cand_modes_i),
      .cand_fb_dc_i      (cand_fb_dc_i),
      .free_o            (free),
      .xfm_out_valid_i   (xfm_out_valid_i),
      .xfm_out_col_i     (xfm_out_col_i),
      .xfm_out_u_i       (xfm_out_u_i),
      .xfm_out_tag_i     (xfm_out_tag_i),
      .out_valid_o       (out_valid),
      .out_beat_o        (out_beat),
      .out_type_o        (out_type),
      .out_data_i        (out_data_i),
      .cs_wr_en_o        (cs_wr_en),
      .cs_wr_slot_o      (cs_wr_slot),
      .cs_wr_block_o     (cs_wr_block),
      .cs_wr_u_o         (cs_wr_u),
      .cs_wr_col_o       (cs_wr_col),
      .cs_free_i         (cs_free_i),
      .cs_slot_i         (cs_slot_i),
      .cs_claim_o        (cs_claim),
      .cs_commit_valid_o (commit_valid),
      .cs_commit_ready_i (cs_commit_ready_i),
      .cs_commit_o       (commit_info),
      .rs_wr_en_o        (rs_wr_en),
      .rs_wr_slot_o      (rs_wr_slot),
      .rs_wr_beat_o      (rs_wr_beat),
      .rs_wr_data_o      (rs_wr_data),
      .rs_free_i         (rs_free_i),
      .rs_commit_valid_o (rs_commit_valid),
      .rs_commit_ready_i (rs_commit_ready_i),
      .rs_commit_o       (rs_commit),
      .cm_valid_o        (cm_valid),
      .cm_beat_o         (cm_beat),
      .cm_data_o         (cm_data),
      .slice_bits_valid_o(slice_bits_valid),
      .slice_bits_o      (slice_bits),
      .ev_fallback_o     (ev_fallback),
      .ref_buf_o         (ref_buf),
      .intra_req_o       (intra_req),
      .idle_o            (idle)
  );

  // small counts as sums, exact up to the proof size
  function automatic logic [SUM_W-1:0] times(logic [MCU_W-1:0] count, logic [SUM_W-1:0] value);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < SLICE_MAX; i++) begin
      if (MCU_W'(i) < count) begin
        sum = sum + value;
      end
    end
    return sum;
  endfunction

  // F of each set and the worst fallback mb
  logic [SETS-1:0][SUM_W-1:0] blocks_worst;
  logic [SETS-1:0][SUM_W-1:0] bound;
  logic [SUM_W-1:0] bound_max;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      blocks_worst[set] = '0;
      for (int k = 0; k < 2; k++) begin
        logic [SUM_W-1:0] dc_worst;
        dc_worst = '0;
        for (int c = 0; c < DC_SYMS; c++) begin
          if (SUM_W'(dc_table_i[set][k][c]) + SUM_W'(c) > dc_worst) begin
            dc_worst = SUM_W'(dc_table_i[set][k][c]) + SUM_W'(c);
          end
        end
        blocks_worst[set] = blocks_worst[set] +
            SUM_W'(k == 0 ? LUMA_BLOCKS : MB_BLOCKS - LUMA_BLOCKS) *
            (dc_worst + SUM_W'(eob_table_i[set][k]));
      end
      bound[set] = SUM_W'(side_table_i[set][SIDE_TYPE_BASE+SYM_W'(MB_FALLBACK)]) +
          blocks_worst[set];
    end
    bound_max = bound[0] > bound[1] ? bound[0] : bound[1];
  end

  // frame-start check of the specification
  logic [MCU_W-1:0] rows_max;
  logic [MCU_W-1:0] count_max;
  logic reject_ref;

  assign rows_max = desc_i.rows_per_slice < desc_i.mcu_rows ? desc_i.rows_per_slice
      : desc_i.mcu_rows;
  assign count_max = MCU_W'(times(rows_max, SUM_W'(desc_i.mcu_cols)));
  assign reject_ref = SUM_W'(desc_i.budget) < SUM_W'(PACKET_BITS) + times(count_max, bound_max);

  // frame state
  logic checking_q;
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
      open_q <= 1'b0;
    end else if (frame_begin_i) begin
      checking_q <= 1'b1;
      open_q <= 1'b0;
    end else if (verdict_valid_i) begin
      checking_q <= 1'b0;
      open_q <= !verdict_reject_i && desc_i.mode == MODE_LINK;
    end else if (cand_valid_i && cand_ready && (cand_job_i.kind == JOB_ABORT ||
                                                  cand_job_i.last_in_frame)) begin
      open_q <= 1'b0;
    end
  end

  // next position, and the start of the next slice where a slice may end early
  logic [MCU_W-1:0] pos_x_q;
  logic [MCU_W-1:0] pos_y_q;
  logic [MCU_W-1:0] slice_row_q;
  logic [MCU_W-1:0] slice_y_q;
  logic slice_dflt_q;
  logic later_slice;
  logic at_next;
  logic at_jump;
  logic [MCU_W-1:0] job_slice_row;
  logic first_ref;
  logic last_in_row_ref;
  logic last_row_ref;

  // a start of any later slice, the slices between them emitted empty
  always_comb begin
    later_slice = 1'b0;
    for (int k = 1; k <= MAX_ROWS; k++) begin
      logic [SUM_W-1:0] start;
      start = SUM_W'(slice_y_q) + times(MCU_W'(k), SUM_W'(desc_i.rows_per_slice));
      if (SUM_W'(cand_job_i.mcu_y) == start) begin
        later_slice = 1'b1;
      end
    end
  end

  assign at_next = cand_job_i.mcu_x == pos_x_q && cand_job_i.mcu_y == pos_y_q;
  assign at_jump = cand_job_i.mcu_x == '0 && later_slice && cand_job_i.mcu_y < desc_i.mcu_rows &&
      !at_next;
  assign job_slice_row = at_jump ? '0 : slice_row_q;
  assign first_ref = cand_job_i.mcu_x == '0 && job_slice_row == '0;
  assign last_in_row_ref = cand_job_i.mcu_x == desc_i.mcu_cols - 1'b1;
  assign last_row_ref = job_slice_row == desc_i.rows_per_slice - 1'b1 ||
      cand_job_i.mcu_y == desc_i.mcu_rows - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_x_q <= '0;
      pos_y_q <= '0;
      slice_row_q <= '0;
      slice_y_q <= '0;
      slice_dflt_q <= 1'b0;
    end else if (frame_begin_i) begin
      pos_x_q <= '0;
      pos_y_q <= '0;
      slice_row_q <= '0;
      slice_y_q <= '0;
    end else if (cand_valid_i && cand_ready && cand_job_i.kind != JOB_ABORT) begin
      if (first_ref) begin
        slice_y_q <= cand_job_i.mcu_y;
        slice_dflt_q <= cand_dflt_i;
      end
      if (last_in_row_ref) begin
        pos_x_q <= '0;
        pos_y_q <= cand_job_i.mcu_y + 1'b1;
        slice_row_q <= last_row_ref ? '0 : job_slice_row + 1'b1;
      end else begin
        pos_x_q <= cand_job_i.mcu_x + 1'b1;
        pos_y_q <= cand_job_i.mcu_y;
        slice_row_q <= job_slice_row;
      end
    end
  end

  // no link job is a fill or a drop
  logic job_legal;

  always_comb begin
    job_legal = open_q && side_ready;
    unique case (cand_job_i.kind)
      JOB_MCU:   job_legal = job_legal && SUM_W'(cand_fb_bits_i) <= blocks_worst[cand_dflt_i];
      JOB_ABORT: job_legal = open_q;
      default:   job_legal = 1'b0;
    endcase
    if (cand_job_i.kind != JOB_ABORT) begin
      job_legal = job_legal && SUM_W'(cand_inter_bits_i) <= SUM_W'(BLOCK_BITS_MAX) &&
          SUM_W'(cand_intra_bits_i) <= SUM_W'(BLOCK_BITS_MAX) && (at_next || at_jump) &&
          cand_job_i.first_in_slice == first_ref &&
          cand_job_i.last_in_row == last_in_row_ref &&
          cand_job_i.last_in_slice == (last_in_row_ref && last_row_ref) &&
          cand_job_i.last_in_frame == (last_in_row_ref &&
                                       cand_job_i.mcu_y == desc_i.mcu_rows - 1'b1) &&
          (first_ref || cand_dflt_i == slice_dflt_q);
    end
  end

  // length look-ups answered from the tables two cycles later
  logic [LEN_LAT-1:0][LEN_LANES-1:0] lane_valid;
  logic [LEN_LAT-1:0][LEN_LANES-1:0] lane_dflt;
  jv_table_e [LEN_LAT-1:0][LEN_LANES-1:0] lane_table;
  logic [LEN_LAT-1:0][LEN_LANES-1:0][SYM_W-1:0] lane_symbol;
  logic lanes_answered;

  jv_fv_lanes #(
      .SETS     (SETS),
      .SIDE_USED(SIDE_USED)
  ) u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (len_rd_valid),
      .rd_dflt_i   (len_rd_dflt),
      .rd_table_i  (len_rd_table),
      .rd_symbol_i (len_rd_symbol),
      .rd_len_i    (len_rd_len_i),
      .side_table_i(side_table_i),
      .dc_table_i  (dc_table_i),
      .eob_table_i (eob_table_i),
      .zrl_table_i (zrl_table_i),
      .valid_o     (lane_valid),
      .dflt_o      (lane_dflt),
      .table_o     (lane_table),
      .symbol_o    (lane_symbol),
      .answered_o  (lanes_answered)
  );

  logic lengths_legal;

  always_comb begin
    lengths_legal = 1'b1;
    for (int set = 0; set < SETS; set++) begin
      for (int s = 0; s < SIDE_USED; s++) begin
        lengths_legal = lengths_legal && side_table_i[set][s] <= CLEN_W'(CODE_W);
      end
      for (int k = 0; k < 2; k++) begin
        for (int c = 0; c < DC_SYMS; c++) begin
          lengths_legal = lengths_legal && dc_table_i[set][k][c] <= CLEN_W'(CODE_W);
        end
        lengths_legal = lengths_legal && eob_table_i[set][k] <= CLEN_W'(CODE_W) &&
            zrl_table_i[set][k] <= CLEN_W'(CODE_W);
      end
    end
  end

  // a stalled candidate stays put
  logic cand_held_q;
  logic [$bits(jv_job_t)+3*MCU_BITS_W+3:0] cand_last_q;
  logic [$bits(jv_job_t)+3*MCU_BITS_W+3:0] cand_now;

  assign cand_now = {
    cand_job_i,
    cand_dflt_i,
    cand_skip_ok_i,
    cand_inter_ok_i,
    cand_inter_bits_i,
    cand_intra_bits_i,
    cand_fb_bits_i,
    1'b0
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_held_q <= 1'b0;
    end else begin
      cand_held_q <= cand_valid_i && !cand_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_last_q <= cand_now;
  end

  // shadow and tables held through the frame
  jv_desc_t desc_last_q;
  logic [SETS-1:0][SIDE_USED-1:0][CLEN_W-1:0] side_last_q;
  logic [SETS-1:0][1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_last_q;
  logic [SETS-1:0][1:0][CLEN_W-1:0] eob_last_q;
  logic [SETS-1:0][1:0][CLEN_W-1:0] zrl_last_q;

  always_ff @(posedge clk_i) begin
    desc_last_q <= desc_i;
    side_last_q <= side_table_i;
    dc_last_q   <= dc_table_i;
    eob_last_q  <= eob_table_i;
    zrl_last_q  <= zrl_table_i;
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

  // small frames, and the shadow and the tables change only at frame start
  logic geometry_legal;
  logic shadow_held;
  logic bounds_given;
  logic begin_legal;

  assign geometry_legal = desc_i.mcu_cols != '0 && desc_i.mcu_cols <= MCU_W'(MAX_COLS) &&
      desc_i.mcu_rows != '0 && desc_i.mcu_rows <= MCU_W'(MAX_ROWS) &&
      desc_i.rows_per_slice != '0;
  assign shadow_held = desc_i == desc_last_q && side_table_i == side_last_q &&
      dc_table_i == dc_last_q && eob_table_i == eob_last_q && zrl_table_i == zrl_last_q;
  assign bounds_given = SUM_W'(fb_current_i) == bound[0] && SUM_W'(fb_default_i) == bound[1];
  assign begin_legal = idle && !checking_q && !cand_valid_i && !commit_valid && !rs_commit_valid;

  `JV_FV_ASSUME(geometry_m, geometry_legal)
  `JV_FV_ASSUME(shadow_held_m, frame_begin_i || shadow_held)
  `JV_FV_ASSUME(lengths_m, lengths_legal)

  // jv_huff answers every lane with latency 2
  `JV_FV_ASSUME(lanes_m, lanes_answered)

  // F of each set as jv_md_guard gives it
  `JV_FV_ASSUME(bounds_m, bounds_given)

  // a frame starts once the previous one has left, and gets one verdict by the specification
  `JV_FV_ASSUME(begin_idle_m, !frame_begin_i || begin_legal)
  `JV_FV_ASSUME(verdict_m, !verdict_valid_i || (checking_q && !frame_begin_i))
  `JV_FV_ASSUME(reject_m, !verdict_valid_i || verdict_reject_i == reject_ref)

  // a header parity error comes after the verdict
  `JV_FV_ASSUME(abort_m, !(abort_i && verdict_valid_i))

  // candidates of an accepted frame in raster order, a slice may end early
  `JV_FV_ASSUME(cand_m, !cand_valid_i || job_legal)
  `JV_FV_ASSUME(cand_held_m, !cand_held_q || (cand_valid_i && cand_now == cand_last_q))

  // slots as jv_sym and jv_recw keep them: free after reset, busy only after a commit into
  // them, and the slot next in turn takes a commit whenever it is free
  logic [1:0] cs_free_q;
  logic [1:0] rs_free_q;
  logic [1:0] cs_taken_q;
  logic [1:0] rs_taken_q;
  logic slots_held;
  logic ready_given;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cs_free_q  <= '1;
      rs_free_q  <= '1;
      cs_taken_q <= '0;
      rs_taken_q <= '0;
    end else begin
      cs_free_q  <= cs_free_i;
      rs_free_q  <= rs_free_i;
      cs_taken_q <= commit_valid && cs_commit_ready_i ? 2'b01 << commit_info.slot : '0;
      rs_taken_q <= rs_commit_valid && rs_commit_ready_i ? 2'b01 << rs_commit.slot : '0;
    end
  end

  assign slots_held = (cs_free_q & ~cs_taken_q & ~cs_free_i) == '0 &&
      (rs_free_q & ~rs_taken_q & ~rs_free_i) == '0;
  assign ready_given = (!commit_valid || cs_commit_ready_i == cs_free_i[commit_info.slot]) &&
      (!rs_commit_valid || rs_commit_ready_i == rs_free_i[rs_commit.slot]);

  `JV_FV_ASSUME(slots_held_m, slots_held)
  `JV_FV_ASSUME(ready_m, ready_given)

  // induction invariants over the state of the design, the checker and the harness
  localparam int unsigned READS = 2 * SIDE_USED + 2 * DC_SYMS + 4;
  localparam int unsigned READ_STEPS = (READS + LEN_LANES - 1) / LEN_LANES;
  localparam int unsigned ENTRIES = READ_STEPS * LEN_LANES;
  localparam int unsigned STEP_W = $clog2(READ_STEPS + LEN_LAT + 1);
  localparam int unsigned WIDE_W = 36;
  localparam int unsigned RANGE_W = MVD_W + 1;
  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_SLICE_COUNT = 4'd2;
  localparam logic [3:0] S_SLICE_BOUND = 4'd3;
  localparam logic [3:0] S_SIDE = 4'd4;
  localparam logic [3:0] S_CAT = 4'd5;
  localparam logic [3:0] S_BITS = 4'd6;
  localparam logic [3:0] S_COST = 4'd7;
  localparam logic [3:0] S_TEST = 4'd8;
  localparam logic [3:0] S_PICK = 4'd9;
  localparam logic [3:0] S_CHOOSE = 4'd10;
  localparam logic [3:0] S_UPDATE = 4'd11;
  localparam logic [3:0] S_WAIT = 4'd12;
  localparam logic [3:0] S_WRITE = 4'd13;
  localparam logic [3:0] S_COMMIT = 4'd14;

  // the frame loader's read order
  typedef struct packed {
    logic             dflt;
    jv_table_e        table_id;
    logic [SYM_W-1:0] symbol;
  } read_t;

  function automatic read_t read_entry(int entry);
    read_t read;
    read = '{dflt: 1'b1, table_id: TBL_SIDE, symbol: '0};
    if (entry < SIDE_USED) begin
      read.dflt   = 1'b0;
      read.symbol = SYM_W'(entry);
    end else if (entry < 2 * SIDE_USED) begin
      read.symbol = SYM_W'(entry - SIDE_USED);
    end else if (entry < 2 * SIDE_USED + DC_SYMS) begin
      read.table_id = TBL_DC_LUMA;
      read.symbol   = SYM_W'(entry - 2 * SIDE_USED);
    end else if (entry < 2 * SIDE_USED + 2 * DC_SYMS) begin
      read.table_id = TBL_DC_CHROMA;
      read.symbol   = SYM_W'(entry - 2 * SIDE_USED - DC_SYMS);
    end else begin
      read.table_id = entry % 2 == 1 ? TBL_AC_CHROMA : TBL_AC_LUMA;
      read.symbol   = (entry / 2) % 2 == 1 ? SYM_ZRL : SYM_EOB;
    end
    return read;
  endfunction

  // the length each read returns
  logic [ENTRIES-1:0][CLEN_W-1:0] entry_len;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (e < SIDE_USED) begin
        entry_len[e] = side_table_i[0][e];
      end else if (e < 2 * SIDE_USED) begin
        entry_len[e] = side_table_i[1][e-SIDE_USED];
      end else if (e < 2 * SIDE_USED + 2 * DC_SYMS) begin
        entry_len[e] = dc_table_i[1][(e-2*SIDE_USED)/DC_SYMS][(e-2*SIDE_USED)%DC_SYMS];
      end else if ((e / 2) % 2 == 1) begin
        entry_len[e] = zrl_table_i[1][e%2];
      end else begin
        entry_len[e] = eob_table_i[1][e%2];
      end
    end
  end

  // loader progress, the lengths written so far and the checker's copy of them
  logic run;
  logic ready;
  logic [STEP_W-1:0] step;
  logic [ENTRIES-1:0] written;
  logic step_ok;
  logic reads_ok;
  logic loaded_ok;
  logic recorded_ok;
  logic lanes_copied;

  assign run = u_dut.u_frame.side_run_q;
  assign ready = u_dut.u_frame.side_ready_q;
  assign step = u_dut.u_frame.side_step_q;
  assign step_ok = !run || (!ready && step <= STEP_W'(READ_STEPS + LEN_LAT));

  always_comb begin
    reads_ok = u_dut.u_frame.rd_valid_q ==
        (run && step >= STEP_W'(1) && step <= STEP_W'(READ_STEPS) ? '1 : '0);
    for (int k = 0; k < LEN_LAT; k++) begin
      reads_ok = reads_ok && lane_valid[k] ==
          (run && step >= STEP_W'(k + 2) && step <= STEP_W'(READ_STEPS + k + 1) ? '1 : '0);
    end
    for (int i = 0; i < LEN_LANES; i++) begin
      if (run && step >= STEP_W'(1) && step <= STEP_W'(READ_STEPS)) begin
        reads_ok = reads_ok &&
            u_dut.u_frame.rd_q[i] == read_entry((int'(step) - 1) * LEN_LANES + i);
      end
      for (int k = 0; k < LEN_LAT; k++) begin
        if (lane_valid[k][i]) begin
          reads_ok = reads_ok &&
              {lane_dflt[k][i], lane_table[k][i], lane_symbol[k][i]} ==
              read_entry((int'(step) - 2 - k) * LEN_LANES + i);
        end
      end
    end
  end

  always_comb begin
    loaded_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      written[e] = ready || (run && step >= STEP_W'(LEN_LAT + 1) &&
                             e < (int'(step) - LEN_LAT - 1) * LEN_LANES);
      if (written[e] && !frame_begin_i) begin
        loaded_ok = loaded_ok && u_dut.u_frame.len_q[e] == entry_len[e];
      end
    end
  end

  always_comb begin
    recorded_ok = 1'b1;
    for (int set = 0; set < SETS; set++) begin
      for (int e = 0; e < SIDE_USED; e++) begin
        recorded_ok = recorded_ok &&
            u_dut.u_decide_check.side_seen_q[set][e] == written[set*SIDE_USED+e];
        if (written[set*SIDE_USED+e] && !frame_begin_i) begin
          recorded_ok = recorded_ok && u_dut.u_decide_check.side_q[set][e] == side_table_i[set][e];
        end
      end
    end
  end

  always_comb begin
    lanes_copied = u_dut.u_decide_check.lane_valid_q == lane_valid;
    for (int k = 0; k < LEN_LAT; k++) begin
      for (int i = 0; i < LEN_LANES; i++) begin
        if (lane_valid[k][i]) begin
          lanes_copied = lanes_copied &&
              u_dut.u_decide_check.lane_dflt_q[k][i] == lane_dflt[k][i] &&
              u_dut.u_decide_check.lane_table_q[k][i] == lane_table[k][i] &&
              u_dut.u_decide_check.lane_symbol_q[k][i] == lane_symbol[k][i];
        end
      end
    end
  end

  `JV_FV_ASSERT(loader_step_a, step_ok)
  `JV_FV_ASSERT(loader_reads_a, reads_ok)
  `JV_FV_ASSERT(loader_lengths_a, loaded_ok)
  `JV_FV_ASSERT(check_lengths_a, recorded_ok)
  `JV_FV_ASSERT(check_lanes_a, lanes_copied)

  // frame state
  logic accepted;
  logic [3:0] state;
  logic accepted_ok;
  logic checking_ok;

  assign accepted = u_dut.u_decide_check.frame_open_q;
  assign state = u_dut.state_q;
  assign accepted_ok = !accepted || frame_begin_i || (!reject_ref && desc_i.mode == MODE_LINK);
  assign checking_ok = !checking_q || (!accepted && !open_q && !run && !ready &&
      state == S_IDLE && pos_x_q == '0 && pos_y_q == '0 && slice_row_q == '0 &&
      slice_y_q == '0);

  `JV_FV_ASSERT(state_a, state <= S_COMMIT)
  `JV_FV_ASSERT(accepted_a, accepted_ok)
  `JV_FV_ASSERT(loader_frame_a, !(run || ready) || accepted)
  `JV_FV_ASSERT(open_a, !open_q || accepted)
  `JV_FV_ASSERT(checking_a, checking_ok)

  // next position in the harness, and the job in hand
  jv_job_t job;
  logic in_hand;
  logic at_start;
  logic [MCU_W-1:0] next_rows;
  logic [SUM_W-1:0] slice_count;
  logic [SUM_W-1:0] next_index;
  logic [MCU_W-1:0] job_row;
  logic [MCU_W-1:0] job_rows;
  logic [SUM_W-1:0] job_count;
  logic [SUM_W-1:0] job_index;
  logic position_ok;
  logic job_ok;
  logic flags_ok;
  logic after_ok;

  assign job = u_dut.u_decide_check.job_q;
  assign in_hand = state != S_IDLE && !u_dut.abort_q;
  assign at_start = pos_x_q == '0 && slice_row_q == '0;
  assign next_rows = desc_i.mcu_rows - slice_y_q < desc_i.rows_per_slice ?
      desc_i.mcu_rows - slice_y_q : desc_i.rows_per_slice;
  assign slice_count = times(next_rows, SUM_W'(desc_i.mcu_cols));
  assign next_index = times(pos_y_q - slice_y_q, SUM_W'(desc_i.mcu_cols)) + SUM_W'(pos_x_q);
  assign job_row = job.mcu_y - slice_y_q;
  assign job_rows = desc_i.mcu_rows - job.mcu_y < desc_i.rows_per_slice ?
      desc_i.mcu_rows - job.mcu_y : desc_i.rows_per_slice;
  assign job_count = times(job_rows, SUM_W'(desc_i.mcu_cols));
  assign job_index = times(job_row, SUM_W'(desc_i.mcu_cols)) + SUM_W'(job.mcu_x);

  assign position_ok = !open_q || frame_begin_i ||
      (pos_x_q < desc_i.mcu_cols && pos_y_q < desc_i.mcu_rows && pos_y_q >= slice_y_q &&
       slice_row_q < desc_i.rows_per_slice && (at_start || slice_row_q == pos_y_q - slice_y_q));

  assign job_ok = u_dut.job_q == job && u_dut.abort_q == (job.kind == JOB_ABORT) &&
      u_dut.inter_blocks_q == u_dut.u_decide_check.inter_bits_q &&
      u_dut.intra_blocks_q == u_dut.u_decide_check.intra_bits_q &&
      u_dut.modes_q == u_dut.u_decide_check.modes_q;

  assign flags_ok = job.kind == JOB_MCU && job.mcu_x < desc_i.mcu_cols &&
      job.mcu_y < desc_i.mcu_rows && job.mcu_y >= slice_y_q &&
      job_row < desc_i.rows_per_slice &&
      job.first_in_slice == (job.mcu_x == '0 && job_row == '0) &&
      job.last_in_row == (job.mcu_x == desc_i.mcu_cols - 1'b1) &&
      job.last_in_slice == (job.last_in_row && (job_row == desc_i.rows_per_slice - 1'b1 ||
                                               job.mcu_y == desc_i.mcu_rows - 1'b1)) &&
      job.last_in_frame == (job.last_in_row && job.mcu_y == desc_i.mcu_rows - 1'b1);

  // the harness has moved one position past the job
  always_comb begin
    if (job.last_in_row) begin
      after_ok = pos_x_q == '0 && pos_y_q == job.mcu_y + 1'b1 &&
          slice_row_q == (job.last_in_slice ? '0 : job_row + 1'b1);
    end else begin
      after_ok = pos_x_q == job.mcu_x + 1'b1 && pos_y_q == job.mcu_y && slice_row_q == job_row;
    end
  end

  `JV_FV_ASSERT(position_a, position_ok)
  `JV_FV_ASSERT(
      hand_abort_a,
      state == S_IDLE || !u_dut.abort_q || (!open_q && (state == S_WAIT || state == S_COMMIT)))
  `JV_FV_ASSERT(hand_first_a, state == S_IDLE || state > S_SLICE_BOUND || job.first_in_slice)
  `JV_FV_ASSERT(hand_frame_a, state == S_IDLE || (accepted && (ready || u_dut.abort_q)))
  `JV_FV_ASSERT(hand_job_a, state == S_IDLE || job_ok)
  `JV_FV_ASSERT(hand_position_a, !in_hand || frame_begin_i || (flags_ok && after_ok))

  // the slots claimed at the end of the wait stay free, so both commits are taken at once
  logic claimed_ok;

  assign claimed_ok = !(state == S_WRITE || state == S_COMMIT) ||
      (cs_free_q[u_dut.cs_slot_q] && (u_dut.abort_q || rs_free_q[u_dut.rs_slot_q]));

  `JV_FV_ASSERT(claimed_a, claimed_ok)
  `JV_FV_ASSERT(commit_ready_a,
                (!commit_valid || cs_commit_ready_i) && (!rs_commit_valid || rs_commit_ready_i))

  // candidate bits of the job, as the guard assumes them
  logic [SUM_W-1:0] fb_slice;
  logic [SIDE_USED-1:0][CLEN_W-1:0] side_set;
  logic blocks_ok;

  assign fb_slice = bound[slice_dflt_q];
  assign side_set = side_table_i[slice_dflt_q];
  assign blocks_ok = u_dut.dflt_q == slice_dflt_q &&
      (job.first_in_slice || u_dut.u_decide_check.slice_set_q == slice_dflt_q) &&
      u_dut.fb_blocks_q == u_dut.u_decide_check.fb_bits_q &&
      SUM_W'(u_dut.u_decide_check.fb_bits_q) <= blocks_worst[slice_dflt_q] &&
      SUM_W'(u_dut.u_decide_check.inter_bits_q) <= SUM_W'(BLOCK_BITS_MAX) &&
      SUM_W'(u_dut.u_decide_check.intra_bits_q) <= SUM_W'(BLOCK_BITS_MAX);

  `JV_FV_ASSERT(hand_blocks_a, !in_hand || frame_begin_i || blocks_ok)

  // phases of the mb in hand, which commits in its last cycle in hand
  logic between;
  logic deciding;
  logic updated;
  logic handled;

  assign between  = state == S_IDLE && open_q && !at_start && !frame_begin_i;
  assign deciding = in_hand && state >= S_SIDE && state <= S_UPDATE && !frame_begin_i;
  assign updated  = in_hand && state >= S_WAIT && !frame_begin_i;
  assign handled  = in_hand && !frame_begin_i;

  // guard values of the slice: U, n and B
  logic [SUM_W-1:0] check_used;
  logic [SUM_W-1:0] check_left;
  logic [SUM_W-1:0] used_ref;
  logic [SUM_W-1:0] left_ref;
  logic [SUM_W-1:0] budget_ref;
  logic [SUM_W-1:0] reserve_ref;
  logic [SUM_W-1:0] rest_ref;
  logic [SUM_W-1:0] dut_used;
  logic [SUM_W-1:0] dut_left;

  assign check_used = u_dut.u_decide_check.used_q;
  assign check_left = u_dut.u_decide_check.left_q;
  assign used_ref = job.first_in_slice ? '0 : check_used;
  assign left_ref = job.first_in_slice ? job_count : check_left;
  assign budget_ref = SUM_W'(desc_i.budget) - SUM_W'(PACKET_BITS);
  assign reserve_ref = times(MCU_W'(left_ref), fb_slice);
  assign rest_ref = times(MCU_W'(left_ref - 1'b1), fb_slice);
  assign dut_used = SUM_W'(u_dut.used_q);
  assign dut_left = SUM_W'(u_dut.left_q);

  logic count_ok;
  logic registers_ok;
  logic between_ok;
  logic deciding_ok;
  logic updated_ok;
  logic done_ok;

  assign count_ok = (!handled || left_ref == slice_count - job_index) &&
      (!between || check_left == slice_count - next_index);

  assign registers_ok = u_dut.slice_bits_q == RESULT_W'(u_dut.used_q) &&
      (!(between || (in_hand && state >= S_SLICE_BOUND)) || frame_begin_i ||
       SUM_W'(u_dut.budget_q) == budget_ref) &&
      (!(in_hand && state == S_SLICE_COUNT) || u_dut.rows_q == job_rows) &&
      (!(in_hand && state == S_SLICE_BOUND) || SUM_W'(u_dut.count_q) == job_count);

  assign between_ok = !between || (dut_used == check_used && dut_left == times(
      MCU_W'(check_left), fb_slice
  ) && check_used + times(
      MCU_W'(check_left), fb_slice
  ) <= budget_ref && u_dut.u_decide_check.slice_set_q == slice_dflt_q);

  assign deciding_ok = !deciding || (dut_used == used_ref && dut_left == reserve_ref &&
      left_ref != '0 && used_ref + reserve_ref <= budget_ref &&
      (state < S_CAT || SUM_W'(u_dut.rest_q) == rest_ref) &&
      (state < S_BITS || SUM_W'(u_dut.base_q) == used_ref + rest_ref));

  assign updated_ok = !updated || (dut_used == used_ref + u_dut.u_decide_check.bits &&
      dut_left == rest_ref && SUM_W'(u_dut.chosen_bits_q) == u_dut.u_decide_check.bits &&
      dut_used + dut_left <= budget_ref);

  logic signed [SUM_W-1:0] slice_budget_ref;
  logic signed [SUM_W-1:0] check_used_signed;
  logic check_budget_ok;

  assign slice_budget_ref = $signed(budget_ref);
  assign check_used_signed = $signed(check_used);
  assign check_budget_ok = u_dut.u_decide_check.budget_q == slice_budget_ref;
  assign done_ok = (!u_dut.slice_done_q ||
                    (dut_used == check_used && check_used_signed <= u_dut.u_decide_check.budget_q)) &&
      (!(between || u_dut.slice_done_q) || frame_begin_i || check_budget_ok) &&
      (!handled || job.first_in_slice || check_budget_ok);

  // U + n F <= B before each decision, and U + b + (n - 1) F <= B after it
  `JV_FV_ASSERT(count_a, count_ok)
  `JV_FV_ASSERT(registers_a, registers_ok)
  `JV_FV_ASSERT(between_a, between_ok)
  `JV_FV_ASSERT(deciding_a, deciding_ok)
  `JV_FV_ASSERT(updated_a, updated_ok)
  `JV_FV_ASSERT(slice_done_a, done_ok)

  // vector predictor and the candidate bits of the mb in hand
  logic [MV_W-1:0] mag_x;
  logic [MV_W-1:0] mag_y;
  logic [SUM_W-1:0] prev_mag_x;
  logic [SUM_W-1:0] prev_mag_y;
  logic in_range_ref;
  logic prev_in_range;
  logic [SUM_W-1:0] vector_ref;
  logic [SUM_W-1:0] modes_ref;
  logic [MB_TYPES-1:0][SUM_W-1:0] bits_ref;

  assign mag_x = job.mv_x < 0 ? MV_W'(-job.mv_x) : MV_W'(job.mv_x);
  assign mag_y = job.mv_y < 0 ? MV_W'(-job.mv_y) : MV_W'(job.mv_y);
  assign in_range_ref = mag_x <= MV_W'(desc_i.hrange) && mag_y <= MV_W'(desc_i.vrange);
  logic signed [MV_W+1:0] prev_x;
  logic signed [MV_W+1:0] prev_y;

  assign prev_x = u_dut.u_decide_check.prev_mv_x_q;
  assign prev_y = u_dut.u_decide_check.prev_mv_y_q;
  assign prev_mag_x = prev_x < 0 ? SUM_W'(-prev_x) : SUM_W'(prev_x);
  assign prev_mag_y = prev_y < 0 ? SUM_W'(-prev_y) : SUM_W'(prev_y);
  assign prev_in_range = !u_dut.u_decide_check.prev_inter_q ||
      (prev_mag_x <= SUM_W'(desc_i.hrange) && prev_mag_y <= SUM_W'(desc_i.vrange));

  always_comb begin
    vector_ref = SUM_W'(side_set[SIDE_MVD_BASE+SYM_W'(u_dut.u_decide_check.cat_x)]) +
        SUM_W'(u_dut.u_decide_check.cat_x) +
        SUM_W'(side_set[SIDE_MVD_BASE+SYM_W'(u_dut.u_decide_check.cat_y)]) +
        SUM_W'(u_dut.u_decide_check.cat_y);
    modes_ref = '0;
    for (int b = 0; b < LUMA_BLOCKS; b++) begin
      modes_ref = modes_ref +
          SUM_W'(side_set[SIDE_MODE_BASE+SYM_W'(u_dut.u_decide_check.modes_q[b])]);
    end
    bits_ref[MB_SKIP] = SUM_W'(side_set[SIDE_TYPE_BASE+SYM_W'(MB_SKIP)]);
    bits_ref[MB_INTER] = SUM_W'(side_set[SIDE_TYPE_BASE+SYM_W'(MB_INTER)]) + vector_ref +
        SUM_W'(u_dut.u_decide_check.inter_bits_q);
    bits_ref[MB_INTRA] = SUM_W'(side_set[SIDE_TYPE_BASE+SYM_W'(MB_INTRA)]) + modes_ref +
        SUM_W'(u_dut.u_decide_check.intra_bits_q);
    bits_ref[MB_FALLBACK] = SUM_W'(side_set[SIDE_TYPE_BASE+SYM_W'(MB_FALLBACK)]) +
        SUM_W'(u_dut.fb_blocks_q);
  end

  logic prev_ok;
  logic vector_ok;
  logic bits_ok;
  logic sums_ok;
  logic choice_ok;

  assign prev_ok = (!updated ||
                    (u_dut.prev_inter_q == (u_dut.type_q == MB_INTER) &&
                     u_dut.prev_mv_x_q == job.mv_x && u_dut.prev_mv_y_q == job.mv_y)) &&
      (updated || (u_dut.prev_inter_q == u_dut.u_decide_check.prev_inter_q &&
                   u_dut.u_decide_check.prev_mv_x_q == (MV_W + 2)'(u_dut.prev_mv_x_q) &&
                   u_dut.u_decide_check.prev_mv_y_q == (MV_W + 2)'(u_dut.prev_mv_y_q))) &&
      (!((between && pos_x_q != '0) || (handled && job.mcu_x != '0)) || prev_in_range);

  assign vector_ok = (!(handled && state >= S_CAT) || u_dut.in_range_q == in_range_ref) &&
      (!(handled && state >= S_CAT) ||
       (u_dut.mvd_x_q == RANGE_W'(u_dut.u_decide_check.mvd_x) &&
        u_dut.mvd_y_q == RANGE_W'(u_dut.u_decide_check.mvd_y)));

  always_comb begin
    bits_ok = 1'b1;
    if (handled && state >= S_BITS && state <= S_COST) begin
      bits_ok = SUM_W'(u_dut.mode_bits_q) == modes_ref &&
          (!u_dut.in_range_q || SUM_W'(u_dut.vector_bits_q) == vector_ref);
    end
    if (handled && state >= S_COST) begin
      for (int c = 0; c < MB_TYPES; c++) begin
        if (c != MB_INTER || u_dut.in_range_q) begin
          bits_ok = bits_ok && SUM_W'(u_dut.bits_q[c]) == bits_ref[c];
        end
      end
    end
  end

  always_comb begin
    sums_ok = 1'b1;
    if (handled && state >= S_TEST) begin
      for (int c = 0; c < MB_TYPES; c++) begin
        sums_ok = sums_ok && u_dut.need_q[c] == u_dut.base_q + WIDE_W'(u_dut.bits_q[c]);
      end
    end
    if (handled && state >= S_TEST && state <= S_UPDATE) begin
      sums_ok = sums_ok && u_dut.forced_sum_q == u_dut.used_q + u_dut.left_q;
    end
    if (handled && state >= S_PICK) begin
      for (int c = 0; c < MB_TYPES; c++) begin
        sums_ok = sums_ok && u_dut.allowed_q[c] == (u_dut.need_q[c] <= u_dut.budget_q);
      end
      sums_ok = sums_ok && u_dut.forced_q == (u_dut.forced_sum_q > u_dut.budget_q);
    end
  end

  // only an allowed candidate is picked, and the fallback when nothing else is
  always_comb begin
    choice_ok = 1'b1;
    if (handled && state == S_CHOOSE) begin
      if (u_dut.pair_low_valid_q) begin
        choice_ok = !u_dut.forced_q && u_dut.allowed_q[u_dut.pair_low_type_q] &&
            (u_dut.pair_low_type_q == MB_SKIP ||
             (u_dut.pair_low_type_q == MB_INTER && u_dut.in_range_q));
      end
      choice_ok = choice_ok && (u_dut.pair_high_type_q == MB_FALLBACK ||
          (u_dut.pair_high_type_q == MB_INTRA && !u_dut.forced_q &&
           u_dut.allowed_q[MB_INTRA]));
    end
    if (handled && state >= S_UPDATE) begin
      choice_ok = u_dut.chosen_bits_q == u_dut.bits_q[u_dut.type_q] &&
          (u_dut.type_q == MB_FALLBACK ||
           (!u_dut.forced_q && u_dut.allowed_q[u_dut.type_q])) &&
          (u_dut.type_q != MB_INTER || u_dut.in_range_q);
    end
  end

  `JV_FV_ASSERT(prev_a, prev_ok)
  `JV_FV_ASSERT(vector_a, vector_ok)
  `JV_FV_ASSERT(bits_a, bits_ok)
  `JV_FV_ASSERT(sums_a, sums_ok)
  `JV_FV_ASSERT(choice_a, choice_ok)

  // reachable cases, the decision at the update and, in the deep run, the commit and slice end
  logic commit;
  logic update;

  assign commit = commit_valid && cs_commit_ready_i && commit_info.kind != MCU_ABORT;
  assign update = state == S_UPDATE;

  `JV_FV_COVER(intra_c, update && u_dut.type_q == MB_INTRA && u_dut.dflt_q)
  `JV_FV_COVER(fallback_c, update && u_dut.type_q == MB_FALLBACK && !u_dut.forced_q)
  `JV_FV_COVER(limit_c, update && dut_used + SUM_W'(u_dut.chosen_bits_q) + rest_ref == budget_ref)

  // the first frame after reset is an intra frame, so skip and inter need a second one
`ifdef JV_FV_DEEP
  `JV_FV_COVER(skip_c, update && u_dut.type_q == MB_SKIP)
  `JV_FV_COVER(inter_c, update && u_dut.type_q == MB_INTER)
  `JV_FV_COVER(commit_c, commit && commit_info.kind == MCU_CODED && commit_info.last_in_slice)
  `JV_FV_COVER(slice_c, slice_bits_valid && slice_bits != '0)
`endif

endmodule

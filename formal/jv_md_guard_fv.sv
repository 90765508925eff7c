`include "jv_assert.svh"
`include "jv_fv.svh"

module jv_md_guard_fv
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    parameter int unsigned MAX_COLS = 3,
    parameter int unsigned MAX_ROWS = 2,
    localparam int unsigned SETS = 2,
    localparam int unsigned SLICE_MAX = MAX_COLS * MAX_ROWS,
    localparam int unsigned INDEX_W = $clog2(SLICE_MAX + 1),
    localparam int unsigned QUEUE_W = 3,
    localparam int unsigned QUEUE_DEPTH = 1 << QUEUE_W,
    // the guard counts at most seven unreported mcus
    localparam int unsigned IN_FLIGHT_MAX = QUEUE_DEPTH - 1,
    localparam int unsigned SUM_W = 40,
    localparam int unsigned ALLOW_W = MCU_BITS_W + 2,
    localparam int unsigned ROW_END_BITS = 31,
    localparam int unsigned AGE_W = 6,
    localparam int unsigned VERDICT_BOUND = 32,
    localparam int unsigned DECIDE_BOUND = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input jv_desc_t desc_i,
    input logic     frame_begin_i,

    input logic [     SETS-1:0][       1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_table_i,
    input logic [     SETS-1:0][       1:0][ CLEN_W-1:0]             eob_table_i,
    input logic [     SETS-1:0][       1:0][ CLEN_W-1:0]             zrl_table_i,
    input logic                                                      qt_min_ok_i,
    input logic [LEN_LANES-1:0][CLEN_W-1:0]                          len_rd_len_i,

    input logic                     res_valid_i,
    input jv_job_t                  res_job_i,
    input logic    [MCU_BITS_W-1:0] res_coded_i,
    input logic    [MCU_BITS_W-1:0] res_fallback_i,

    input logic                pk_drop_i,
    input logic                pk_mcu_done_i,
    input logic [BUDGET_W-1:0] pk_data_bits_i,

    input logic cs_commit_ready_i
);

  logic                                                   verdict_valid;
  logic                                                   verdict_reject;
  logic                                                   frame_ok;
  logic                                                   fb_bound_valid;
  logic         [  BUDGET_W-1:0]                          fb_bound;
  logic                                                   lanes_active;
  logic         [ LEN_LANES-1:0]                          len_rd_valid;
  logic         [ LEN_LANES-1:0]                          len_rd_dflt;
  jv_table_e    [ LEN_LANES-1:0]                          len_rd_table;
  logic         [ LEN_LANES-1:0][  SYM_W-1:0]             len_rd_symbol;
  logic         [           1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len;
  logic         [           1:0][ CLEN_W-1:0]             eob_len;
  logic         [           1:0][ CLEN_W-1:0]             zrl_len;
  logic         [MCU_BITS_W-1:0]                          fill_bits;
  logic         [  BUDGET_W-1:0]                          fb_current;
  logic         [  BUDGET_W-1:0]                          fb_default;
  logic                                                   res_ready;
  logic                                                   commit_valid;
  jv_mcu_info_t                                           commit_info;
  logic                                                   slice_bits_valid;
  logic         [  RESULT_W-1:0]                          slice_bits;
  logic                                                   ev_reject;
  logic                                                   ev_fallback;
  logic                                                   busy;

  jv_md_guard u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_i            (desc_i),
      .frame_begin_i     (frame_begin_i),
      .qt_min_ok_i       (qt_min_ok_i),
      .verdict_valid_o   (verdict_valid),
      .verdict_reject_o  (verdict_reject),
      .frame_ok_o        (frame_ok),
      .fb_bound_valid_o  (fb_bound_valid),
      .fb_bound_o        (fb_bound),
      .lanes_active_o    (lanes_active),
      .len_rd_valid_o    (len_rd_valid),
      .len_rd_dflt_o     (len_rd_dflt),
      .len_rd_table_o    (len_rd_table),
      .len_rd_symbol_o   (len_rd_symbol),
      .len_rd_len_i      (len_rd_len_i),
      .dc_len_o          (dc_len),
      .eob_len_o         (eob_len),
      .zrl_len_o         (zrl_len),
      .fill_bits_o       (fill_bits),
      .fb_current_o      (fb_current),
      .fb_default_o      (fb_default),
      .res_valid_i       (res_valid_i),
      .res_ready_o       (res_ready),
      .res_job_i         (res_job_i),
      .res_coded_i       (res_coded_i),
      .res_fallback_i    (res_fallback_i),
      .pk_mcu_done_i     (pk_mcu_done_i),
      .pk_data_bits_i    (pk_data_bits_i),
      .cs_commit_valid_o (commit_valid),
      .cs_commit_ready_i (cs_commit_ready_i),
      .slot_pass_i       (1'b0),
      .cs_commit_o       (commit_info),
      .slice_bits_valid_o(slice_bits_valid),
      .slice_bits_o      (slice_bits),
      .ev_reject_o       (ev_reject),
      .ev_fallback_o     (ev_fallback),
      .busy_o            (busy)
  );

  // allowance of e bits, one stuffed byte for each byte they can complete
  function automatic logic [ALLOW_W-1:0] allowance(logic [ALLOW_W-1:0] bits);
    return bits + ((bits + ALLOW_W'(7)) & ~ALLOW_W'(7));
  endfunction

  // products of small counts as sums, exact up to the proof size
  function automatic logic [INDEX_W-1:0] mcus(logic [MCU_W-1:0] rows, logic [INDEX_W-1:0] cols);
    logic [INDEX_W-1:0] sum;
    sum = '0;
    for (int row = 0; row < MAX_ROWS; row++) begin
      if (MCU_W'(row) < rows) begin
        sum = sum + cols;
      end
    end
    return sum;
  endfunction

  function automatic logic [SUM_W-1:0] times(logic [INDEX_W-1:0] count, logic [SUM_W-1:0] value);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < SLICE_MAX; i++) begin
      if (INDEX_W'(i) < count) begin
        sum = sum + value;
      end
    end
    return sum;
  endfunction

  logic take;
  logic commit;
  logic report;

  assign take   = res_valid_i && res_ready;
  assign commit = commit_valid && cs_commit_ready_i;
  assign report = pk_mcu_done_i;

  // blocks per mcu
  logic [2:0] luma_count;
  logic [2:0] chroma_count;

  // a link macroblock has the 4:2:0 blocks whatever CHROMA says
  jv_chroma_e block_format;

  assign block_format = desc_i.mode == MODE_LINK ? CF_420 : desc_i.chroma;

  always_comb begin
    unique case (block_format)
      CF_GRAY: luma_count = 3'd1;
      CF_420:  luma_count = 3'd4;
      CF_422:  luma_count = 3'd2;
      default: luma_count = 3'd1;
    endcase
    chroma_count = block_format == CF_GRAY ? 3'd0 : 3'd2;
  end

  // code length of the fallback type symbol of each set, as the lanes answered it
  logic [SETS-1:0][CLEN_W-1:0] type_seen_q;

  // reference fallback bound of each set, and the fill mcu of the current set
  logic [SETS-1:0][1:0][ALLOW_W-1:0] block_worst;
  logic [SETS-1:0][ALLOW_W-1:0] fallback_worst;
  logic [SETS-1:0][ALLOW_W-1:0] bound;
  logic [ALLOW_W-1:0] bound_max;
  logic [MCU_BITS_W-1:0] fill_ref;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int k = 0; k < 2; k++) begin
        logic [ALLOW_W-1:0] dc_worst;
        dc_worst = '0;
        for (int c = 0; c < DC_SYMS; c++) begin
          if (ALLOW_W'(dc_table_i[set][k][c]) + ALLOW_W'(c) > dc_worst) begin
            dc_worst = ALLOW_W'(dc_table_i[set][k][c]) + ALLOW_W'(c);
          end
        end
        block_worst[set][k] = dc_worst + ALLOW_W'(eob_table_i[set][k]);
      end
      fallback_worst[set] = ALLOW_W'(luma_count) * block_worst[set][0] +
          ALLOW_W'(chroma_count) * block_worst[set][1];
      bound[set] = allowance(fallback_worst[set]);
      if (desc_i.mode == MODE_LINK) begin
        bound[set] = fallback_worst[set] + ALLOW_W'(type_seen_q[set]);
      end
    end
    bound_max = bound[0] > bound[1] ? bound[0] : bound[1];
    fill_ref = MCU_BITS_W'(luma_count) * MCU_BITS_W'(dc_table_i[0][0][0] + eob_table_i[0][0]) +
        MCU_BITS_W'(chroma_count) * MCU_BITS_W'(dc_table_i[0][1][0] + eob_table_i[0][1]);
  end

  // F and the fallback bits of the frame's set, held from the verdict
  logic [ALLOW_W-1:0] frame_bound_q;
  logic [MCU_BITS_W-1:0] frame_worst_q;

  always_ff @(posedge clk_i) begin
    if (verdict_valid) begin
      frame_bound_q <= bound[0];
      frame_worst_q <= MCU_BITS_W'(fallback_worst[0]);
    end
  end

  // reference frame-start check
  logic [MCU_W-1:0] rows_max;
  logic [SUM_W-1:0] need;
  logic geometry_bad;
  logic reject_ref;

  assign rows_max = desc_i.rows_per_slice < desc_i.mcu_rows ? desc_i.rows_per_slice
      : desc_i.mcu_rows;
  assign need = (desc_i.mode == MODE_LINK ? SUM_W'(LINK_OVERHEAD_BITS) :
      SUM_W'(ROW_END_BITS) * SUM_W'(rows_max)) + times(
      mcus(rows_max, INDEX_W'(desc_i.mcu_cols)), SUM_W'(bound_max)
  );
  assign geometry_bad = desc_i.width == '0 || desc_i.width > DIM_W'(MAX_WIDTH) ||
      desc_i.height == '0 || desc_i.height > DIM_W'(MAX_HEIGHT) || desc_i.rows_per_slice == '0 ||
      (desc_i.mode == MODE_LINK && (desc_i.chroma != CF_420 || !qt_min_ok_i));
  assign reject_ref = geometry_bad || SUM_W'(desc_i.budget) < need;

  // frame state
  logic checking_q;
  logic accepted_q;
  logic open_q;
  logic dropped_q;
  logic [AGE_W-1:0] check_age_q;
  logic frame_ok_ref;
  logic dropped;

  assign frame_ok_ref = verdict_valid ? !reject_ref : accepted_q;
  assign dropped = dropped_q || pk_drop_i;

  // next position in raster order
  logic [MCU_W-1:0] pos_x_q;
  logic [MCU_W-1:0] pos_y_q;
  logic [MCU_W-1:0] slice_row_q;
  logic first_in_slice_ref;
  logic last_in_row_ref;
  logic last_row_ref;
  logic last_in_slice_ref;
  logic last_in_frame_ref;
  logic [MCU_W-1:0] slice_rows;
  logic [INDEX_W-1:0] slice_count_ref;
  logic signed [SUM_W-1:0] slice_budget_ref;

  assign first_in_slice_ref = pos_x_q == '0 && slice_row_q == '0;
  assign last_in_row_ref = pos_x_q == desc_i.mcu_cols - 1'b1;
  assign last_row_ref = slice_row_q == desc_i.rows_per_slice - 1'b1 ||
      pos_y_q == desc_i.mcu_rows - 1'b1;
  assign last_in_slice_ref = last_in_row_ref && last_row_ref;
  assign last_in_frame_ref = last_in_row_ref && pos_y_q == desc_i.mcu_rows - 1'b1;
  assign slice_rows = desc_i.mcu_rows - pos_y_q < desc_i.rows_per_slice ?
      desc_i.mcu_rows - pos_y_q : desc_i.rows_per_slice;
  assign slice_count_ref = mcus(slice_rows, INDEX_W'(desc_i.mcu_cols));
  assign slice_budget_ref = $signed(
      SUM_W'(desc_i.budget) - SUM_W'(ROW_END_BITS) * SUM_W'(slice_rows)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
      accepted_q <= 1'b0;
      open_q <= 1'b0;
      dropped_q <= 1'b0;
      check_age_q <= '0;
      pos_x_q <= '0;
      pos_y_q <= '0;
      slice_row_q <= '0;
    end else if (frame_begin_i) begin
      checking_q <= 1'b1;
      accepted_q <= 1'b0;
      open_q <= 1'b0;
      dropped_q <= 1'b0;
      check_age_q <= '0;
      pos_x_q <= '0;
      pos_y_q <= '0;
      slice_row_q <= '0;
    end else begin
      if (checking_q) begin
        check_age_q <= check_age_q + 1'b1;
      end
      if (verdict_valid) begin
        checking_q <= 1'b0;
        accepted_q <= !reject_ref;
        open_q <= !reject_ref;
      end
      if (pk_drop_i) begin
        dropped_q <= 1'b1;
      end
      if (take && res_job_i.kind == JOB_ABORT) begin
        open_q <= 1'b0;
      end else if (take) begin
        if (last_in_frame_ref) begin
          open_q <= 1'b0;
        end
        if (last_in_row_ref) begin
          pos_x_q <= '0;
          pos_y_q <= pos_y_q + 1'b1;
          slice_row_q <= last_row_ref ? '0 : slice_row_q + 1'b1;
        end else begin
          pos_x_q <= pos_x_q + 1'b1;
        end
      end
    end
  end

  // job in hand, from take to commit
  logic job_open_q;
  jv_job_kind_e job_kind_q;
  logic [MCU_BITS_W-1:0] job_coded_q;
  logic [MCU_BITS_W-1:0] job_fallback_q;
  logic [INDEX_W-1:0] job_index_q;
  logic signed [SUM_W-1:0] job_budget_q;
  logic [MCU_W-1:0] job_y_q;
  logic job_first_in_row_q;
  logic job_last_in_row_q;
  logic job_last_in_slice_q;
  logic job_last_in_frame_q;
  logic [INDEX_W-1:0] index_q;
  logic signed [SUM_W-1:0] slice_budget_q;
  logic fallback_seen_q;
  logic slot_q;
  logic slice_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
      index_q <= '0;
      fallback_seen_q <= 1'b0;
      slot_q <= 1'b0;
    end else begin
      if (take) begin
        job_open_q <= 1'b1;
      end else if (commit) begin
        job_open_q <= 1'b0;
      end
      if (take && res_job_i.kind != JOB_ABORT) begin
        index_q <= first_in_slice_ref ? INDEX_W'(1) : index_q + 1'b1;
      end
      if (commit) begin
        fallback_seen_q <= 1'b0;
        slot_q <= !slot_q;
      end else if (ev_fallback) begin
        fallback_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      job_kind_q <= res_job_i.kind;
      job_coded_q <= res_coded_i;
      job_fallback_q <= res_fallback_i;
      job_index_q <= first_in_slice_ref ? '0 : index_q;
      job_budget_q <= first_in_slice_ref ? slice_budget_ref : slice_budget_q;
      job_y_q <= pos_y_q;
      job_first_in_row_q <= pos_x_q == '0;
      job_last_in_row_q <= last_in_row_ref;
      job_last_in_slice_q <= last_in_slice_ref;
      job_last_in_frame_q <= last_in_frame_ref;
    end
    if (take && res_job_i.kind != JOB_ABORT && first_in_slice_ref) begin
      slice_budget_q <= slice_budget_ref;
    end
  end

  // n F for the mcu in hand, F less for each mcu committed in the slice
  logic [SUM_W-1:0] reserve_q;
  logic [SUM_W-1:0] rest;

  assign rest = reserve_q - SUM_W'(frame_bound_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
    end else if (take && res_job_i.kind != JOB_ABORT && first_in_slice_ref) begin
      reserve_q <= times(slice_count_ref, SUM_W'(frame_bound_q));
    end else if (commit && commit_info.kind != MCU_ABORT) begin
      reserve_q <= rest;
    end
  end

  // committed mcus awaiting their packer report
  typedef struct packed {
    logic [INDEX_W-1:0]    index;
    logic [MCU_BITS_W-1:0] bits;
    logic                  first;
    logic                  tag;
  } owed_t;

  owed_t [QUEUE_DEPTH-1:0] owed_q;
  logic [QUEUE_W-1:0] owed_wr_q;
  logic [QUEUE_W-1:0] owed_rd_q;
  logic [QUEUE_W:0] owed_count_q;
  owed_t owed_head;
  logic owed_push;

  assign owed_head = owed_q[owed_rd_q];
  assign owed_push = commit && commit_info.kind != MCU_ABORT;

  // bits of the chosen kind, and the reference bound U of the committed bits
  logic [MCU_BITS_W-1:0] chosen_bits;
  logic [SLICE_MAX-1:0][BUDGET_W-1:0] data_bits_q;
  logic [SLICE_MAX-1:0][ALLOW_W-1:0] chosen_allow_q;
  logic [BUDGET_W-1:0] data_last_q;
  logic [MCU_BITS_W+INDEX_W-1:0] bits_sum_q;
  logic slice_done_q;

  assign chosen_bits = commit_info.kind == MCU_CODED ? job_coded_q : job_fallback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_wr_q <= '0;
      owed_rd_q <= '0;
      owed_count_q <= '0;
      slice_done_q <= 1'b0;
    end else if (frame_begin_i) begin
      owed_wr_q <= '0;
      owed_rd_q <= '0;
      owed_count_q <= '0;
      slice_done_q <= 1'b0;
    end else begin
      if (owed_push) begin
        owed_wr_q <= owed_wr_q + 1'b1;
      end
      if (report) begin
        owed_rd_q <= owed_rd_q + 1'b1;
      end
      owed_count_q <= owed_count_q + (QUEUE_W + 1)'(owed_push) - (QUEUE_W + 1)'(report);
      slice_done_q <= owed_push && job_last_in_slice_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (owed_push) begin
      owed_q[owed_wr_q] <= '{
          index: job_index_q,
          bits: chosen_bits,
          first: job_index_q == '0,
          tag: slice_tag_q
      };
      chosen_allow_q[job_index_q] <= allowance(ALLOW_W'(chosen_bits));
      bits_sum_q <= (job_index_q == '0 ? '0 : bits_sum_q) + (MCU_BITS_W + INDEX_W)'(chosen_bits);
    end
    if (report) begin
      data_bits_q[owed_head.index] <= pk_data_bits_i;
      data_last_q <= pk_data_bits_i;
    end
  end

  // slices told apart in the report queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_tag_q <= 1'b0;
    end else if (take && res_job_i.kind != JOB_ABORT && first_in_slice_ref) begin
      slice_tag_q <= !slice_tag_q;
    end
  end

  logic [SUM_W-1:0] chosen_allow;

  assign chosen_allow = SUM_W'(allowance(ALLOW_W'(chosen_bits)));

  // spec decision for the mcu in hand
  logic [SUM_W-1:0] used_ref;
  logic signed [SUM_W-1:0] forced_sum;
  logic signed [SUM_W-1:0] coded_sum;
  logic signed [SUM_W-1:0] chosen_sum;
  logic forced_ref;
  logic fits_ref;
  jv_mcu_kind_e kind_ref;

  always_comb begin
    used_ref = '0;
    if (job_index_q >= INDEX_W'(2)) begin
      used_ref = SUM_W'(data_bits_q[job_index_q-INDEX_W'(2)]);
    end
    if (job_index_q >= INDEX_W'(1)) begin
      used_ref = used_ref + SUM_W'(chosen_allow_q[job_index_q-INDEX_W'(1)]);
    end
    forced_sum = $signed(used_ref + reserve_q);
    coded_sum  = $signed(used_ref + SUM_W'(allowance(ALLOW_W'(job_coded_q))) + rest);
    chosen_sum = $signed(used_ref + chosen_allow + rest);
    forced_ref = forced_sum > job_budget_q;
    fits_ref   = coded_sum <= job_budget_q;
    unique case (job_kind_q)
      JOB_FILL:  kind_ref = MCU_FILL;
      JOB_ABORT: kind_ref = MCU_ABORT;
      default:   kind_ref = !forced_ref && fits_ref ? MCU_CODED : MCU_FALLBACK;
    endcase
  end

  // decision progress, counted while the report of mcu j - 2 is in
  logic [AGE_W-1:0] decide_age_q;
  logic report_in;

  assign report_in = job_kind_q != JOB_MCU || job_index_q < INDEX_W'(2) || owed_count_q <= 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_age_q <= '0;
    end else if (!job_open_q || commit_valid) begin
      decide_age_q <= '0;
    end else if (report_in) begin
      decide_age_q <= decide_age_q + 1'b1;
    end
  end

  // shadow held through the frame
  jv_desc_t desc_last_q;
  logic [SETS-1:0][1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_table_last_q;
  logic [SETS-1:0][1:0][CLEN_W-1:0] eob_table_last_q;
  logic [SETS-1:0][1:0][CLEN_W-1:0] zrl_table_last_q;
  logic qt_min_ok_last_q;

  always_ff @(posedge clk_i) begin
    desc_last_q <= desc_i;
    dc_table_last_q <= dc_table_i;
    eob_table_last_q <= eob_table_i;
    zrl_table_last_q <= zrl_table_i;
    qt_min_ok_last_q <= qt_min_ok_i;
  end

  logic lengths_legal;

  always_comb begin
    lengths_legal = 1'b1;
    for (int set = 0; set < SETS; set++) begin
      for (int k = 0; k < 2; k++) begin
        for (int c = 0; c < DC_SYMS; c++) begin
          lengths_legal = lengths_legal && dc_table_i[set][k][c] <= CLEN_W'(CODE_W);
        end
        lengths_legal = lengths_legal && eob_table_i[set][k] <= CLEN_W'(CODE_W) &&
            zrl_table_i[set][k] <= CLEN_W'(CODE_W);
      end
    end
  end

  // length look-ups answered from the tables two cycles later, the side lengths left free
  logic [LEN_LAT-1:0][LEN_LANES-1:0] lane_valid;
  logic [LEN_LAT-1:0][LEN_LANES-1:0] lane_dflt;
  jv_table_e [LEN_LAT-1:0][LEN_LANES-1:0] lane_table;
  logic [LEN_LAT-1:0][LEN_LANES-1:0][SYM_W-1:0] lane_symbol;
  logic lanes_answered;

  jv_fv_lanes #(
      .SETS       (SETS),
      .ANSWER_SIDE(1'b0)
  ) u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_valid_i  (len_rd_valid),
      .rd_dflt_i   (len_rd_dflt),
      .rd_table_i  (len_rd_table),
      .rd_symbol_i (len_rd_symbol),
      .rd_len_i    (len_rd_len_i),
      .side_table_i('0),
      .dc_table_i  (dc_table_i),
      .eob_table_i (eob_table_i),
      .zrl_table_i (zrl_table_i),
      .valid_o     (lane_valid),
      .dflt_o      (lane_dflt),
      .table_o     (lane_table),
      .symbol_o    (lane_symbol),
      .answered_o  (lanes_answered)
  );

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < LEN_LANES; i++) begin
      if (lane_valid[LEN_LAT-1][i] && lane_table[LEN_LAT-1][i] == TBL_SIDE &&
          lane_symbol[LEN_LAT-1][i] == SIDE_TYPE_BASE + SYM_W'(MB_FALLBACK)) begin
        type_seen_q[lane_dflt[LEN_LAT-1][i]] <= len_rd_len_i[i];
      end
    end
  end

  // job fields from the raster position
  logic job_legal;

  always_comb begin
    job_legal = 1'b1;
    unique case (res_job_i.kind)
      JOB_MCU:   job_legal = res_fallback_i <= frame_worst_q;
      JOB_FILL:  job_legal = res_coded_i == fill_bits && res_fallback_i == fill_bits;
      JOB_ABORT: job_legal = dropped_q;
      default:   job_legal = 1'b0;
    endcase
    if (res_job_i.kind != JOB_ABORT) begin
      job_legal = job_legal && res_job_i.mcu_x == pos_x_q && res_job_i.mcu_y == pos_y_q &&
          res_job_i.first_in_slice == first_in_slice_ref &&
          res_job_i.last_in_row == last_in_row_ref &&
          res_job_i.last_in_slice == last_in_slice_ref &&
          res_job_i.last_in_frame == last_in_frame_ref;
    end
  end

  // the packer reports D of the slice, at least the codes and at most their allowance
  logic [SUM_W-1:0] data_base;
  logic report_legal;

  assign data_base = owed_head.first ? '0 : SUM_W'(data_last_q);
  assign report_legal = owed_count_q != '0 && (dropped ||
      (SUM_W'(pk_data_bits_i) >= data_base + SUM_W'(owed_head.bits) &&
       SUM_W'(pk_data_bits_i) <= data_base + SUM_W'(allowance(
      ALLOW_W'(owed_head.bits)
  ))));

  // a stalled result stays put
  logic res_held_q;
  logic [$bits(jv_job_t)+2*MCU_BITS_W-1:0] res_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_held_q <= 1'b0;
    end else begin
      res_held_q <= res_valid_i && !res_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    res_last_q <= {res_job_i, res_coded_i, res_fallback_i};
  end

  // environment conditions
  logic shadow_held;
  logic geometry_legal;
  logic begin_legal;
  logic result_legal;
  logic result_held;
  logic in_flight_legal;

  assign shadow_held = desc_i == desc_last_q && dc_table_i == dc_table_last_q &&
      eob_table_i == eob_table_last_q && zrl_table_i == zrl_table_last_q &&
      qt_min_ok_i == qt_min_ok_last_q;
  assign geometry_legal = desc_i.mcu_cols != '0 && desc_i.mcu_cols <= MCU_W'(MAX_COLS) &&
      desc_i.mcu_rows != '0 && desc_i.mcu_rows <= MCU_W'(MAX_ROWS) &&
      desc_i.rows_per_slice <= MCU_W'(MAX_ROWS + 1);
  assign begin_legal = !checking_q && !job_open_q && !res_valid_i &&
      (dropped || (owed_count_q == '0 && !open_q));
  // link frames leave the rate guard to the link path
  assign result_legal = open_q && job_legal && desc_i.mode == MODE_JPEG;
  assign result_held = res_valid_i && {res_job_i, res_coded_i, res_fallback_i} == res_last_q;
  assign in_flight_legal = owed_count_q < (QUEUE_W + 1)'(IN_FLIGHT_MAX);

  // legal environment
`ifdef FORMAL
  // reset in the first cycle only, and the first frame starts right after it; the guard
  // ignores its inputs until a frame starts, so an earlier start loses no state
  logic first_cycle_q = 1'b1;
  logic second_cycle_q = 1'b0;

  always_ff @(posedge clk_i) begin
    first_cycle_q  <= 1'b0;
    second_cycle_q <= first_cycle_q;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (second_cycle_q) begin
      assume (frame_begin_i);
    end
  end
`endif

  // jv_regs loads the shadow and the current set only at frame start
  `JV_FV_ASSUME(shadow_held_m, frame_begin_i || shadow_held)

  // small frames, the size of the proof
  `JV_FV_ASSUME(geometry_m, geometry_legal)

  // code lengths are at most 16 bits
  `JV_FV_ASSUME(lengths_m, lengths_legal)

  // jv_huff answers every lane with latency 2
  `JV_FV_ASSUME(lanes_m, lanes_answered)

  // a frame starts after the previous verdict, once that frame has left jv_md and the packer
  `JV_FV_ASSUME(begin_idle_m, !frame_begin_i || begin_legal)

  // results only of an accepted frame, in raster order, until its last mcu or its abort
  `JV_FV_ASSUME(result_open_m, !res_valid_i || result_legal)
  `JV_FV_ASSUME(result_held_m, !res_held_q || result_held)

  // one report per committed mcu, in order, with D as the packer keeps it
  `JV_FV_ASSUME(report_m, !report || report_legal)

  // jv_sym and the packer hold fewer mcus than the guard can count
  `JV_FV_ASSUME(in_flight_m, !commit || in_flight_legal)

`ifdef JV_FV_DEEP
  // the deep run takes every result and commit at once, which keeps one timing per mcu
  `JV_FV_ASSUME(eager_m, res_valid_i == (open_q && !job_open_q) && cs_commit_ready_i)
`endif

  // outputs against the job and the current set
  logic lengths_match;
  logic position_match;

  assign lengths_match = dc_len == dc_table_i[0] && eob_len == eob_table_i[0] &&
      zrl_len == zrl_table_i[0];
  assign position_match = commit_info.first_in_row == job_first_in_row_q &&
      commit_info.last_in_row == job_last_in_row_q &&
      commit_info.last_in_slice == job_last_in_slice_q &&
      commit_info.last_in_frame == job_last_in_frame_q;

  // frame-start check against the reference
  `JV_ASSERT(verdict_expected_a, !verdict_valid || checking_q)
  `JV_ASSERT(verdict_reject_a, !verdict_valid || verdict_reject == reject_ref)
  `JV_ASSERT(reject_event_a, ev_reject == (verdict_valid && reject_ref))
  `JV_ASSERT(
      fb_bound_a,
      fb_bound_valid == verdict_valid && (!verdict_valid || fb_bound == BUDGET_W'(bound_max)))
  `JV_ASSERT(frame_ok_a, frame_ok == frame_ok_ref)
  `JV_ASSERT(verdict_progress_a, !checking_q || check_age_q < AGE_W'(VERDICT_BOUND))

  // the check's look-ups pass the lane multiplexer in jv_md, and only while it runs
  `JV_ASSERT(lanes_owned_a, len_rd_valid == '0 || lanes_active)
  `JV_ASSERT(lanes_checking_a, !lanes_active || checking_q)

  // lengths and fill cost handed to the bit counter, until the next frame start loads new ones
  `JV_ASSERT(counter_lengths_a, !accepted_q || frame_begin_i || lengths_match)
  `JV_ASSERT(fill_bits_a, !accepted_q || frame_begin_i || fill_bits == fill_ref)
  `JV_ASSERT(fb_current_a, !accepted_q || frame_begin_i || fb_current == BUDGET_W'(bound[0]))
  `JV_ASSERT(fb_default_a, !accepted_q || frame_begin_i || fb_default == BUDGET_W'(bound[1]))

  // one job in hand from result to commit
  `JV_ASSERT(busy_a, busy == job_open_q)
  `JV_ASSERT(commit_slot_a, !commit_valid || commit_info.slot == slot_q)
  `JV_ASSERT(decide_progress_a, decide_age_q < AGE_W'(DECIDE_BOUND))

  // the decision of the specification, and its position flags
  `JV_ASSERT(decision_a, !commit || dropped_q || commit_info.kind == kind_ref)
  `JV_ASSERT(position_a, !commit || job_kind_q == JOB_ABORT || position_match)
  `JV_ASSERT(fallback_event_a,
             !commit || (fallback_seen_q || ev_fallback) == (commit_info.kind == MCU_FALLBACK))
  `JV_ASSERT(waited_a, !commit || report_in)

  // budget: U + c + (n - 1) F <= B for the chosen cost, and n F never forced
  `JV_ASSERT(budget_a, !commit || dropped_q || job_kind_q != JOB_MCU || chosen_sum <= job_budget_q)
  `JV_ASSERT(unforced_a, !commit || dropped_q || job_kind_q != JOB_MCU || !forced_ref)

  // running budget, left out of the deep run where it costs most
`ifndef JV_FV_DEEP
  // bits known for the open slice, D where reported and the allowance where still in flight
  logic slice_open_q;
  logic [BUDGET_W-1:0] known_data_q;
  logic [SUM_W-1:0] flight_allow_q;
  logic head_current;
  logic [SUM_W-1:0] pushed_allow;
  logic [SUM_W-1:0] popped_allow;
  logic [SUM_W-1:0] known_used;
  logic signed [SUM_W-1:0] known_sum;
  logic signed [SUM_W-1:0] reserve_sum;

  assign head_current = owed_head.tag == slice_tag_q;
  assign pushed_allow = owed_push ? chosen_allow : '0;
  assign popped_allow = report && head_current ? SUM_W'(allowance(ALLOW_W'(owed_head.bits))) : '0;
  assign known_used = SUM_W'(known_data_q) + flight_allow_q;
  assign known_sum = $signed(known_used + chosen_allow + rest);
  assign reserve_sum = $signed(known_used + reserve_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_open_q   <= 1'b0;
      known_data_q   <= '0;
      flight_allow_q <= '0;
    end else if (frame_begin_i) begin
      slice_open_q <= 1'b0;
    end else if (take && res_job_i.kind != JOB_ABORT && first_in_slice_ref) begin
      slice_open_q   <= 1'b1;
      known_data_q   <= '0;
      flight_allow_q <= '0;
    end else begin
      if (report && head_current) begin
        known_data_q <= pk_data_bits_i;
      end
      flight_allow_q <= flight_allow_q + pushed_allow - popped_allow;
    end
  end

  // the bits known for the slice and F for every mcu not yet committed fit B
  `JV_ASSERT(reserve_fits_a, !slice_open_q || dropped_q || reserve_sum <= slice_budget_q)

  // the bits known for the slice, the chosen allowance and F for every later mcu fit B
  `JV_ASSERT(known_fits_a,
             !commit || dropped_q || job_kind_q == JOB_ABORT || known_sum <= job_budget_q)
`endif

  // counted bits of each slice
  `JV_ASSERT(slice_done_a, slice_bits_valid == slice_done_q)
  `JV_ASSERT(slice_bits_a, !slice_bits_valid || dropped_q || slice_bits == RESULT_W'(bits_sum_q))

  // reachable cases, for the cover task
  `JV_COVER(coded_late_c, commit && commit_info.kind == MCU_CODED && job_index_q >= INDEX_W'(2))
  `JV_COVER(fallback_c, commit && commit_info.kind == MCU_FALLBACK)
  `JV_COVER(fallback_late_c,
            commit && commit_info.kind == MCU_FALLBACK && job_index_q >= INDEX_W'(2))
  `JV_COVER(fill_c, commit && commit_info.kind == MCU_FILL)
  `JV_COVER(second_slice_c, commit && job_index_q == '0 && job_y_q != '0)
  `JV_COVER(reject_c, verdict_valid && verdict_reject)
  `JV_COVER(slice_bits_c, slice_bits_valid && !dropped_q)
  `JV_COVER(abort_c, commit && commit_info.kind == MCU_ABORT)

endmodule

`include "jv_assert.svh"
`include "jv_check.svh"

module jv_md_decide_check
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    localparam int unsigned SETS = 2,
    localparam int unsigned SIDE_USED = int'(SIDE_MVD_BASE) + MVD_W + 2,
    localparam int unsigned SIDE_W = $clog2(SIDE_USED),
    localparam int unsigned SUM_W = 48,
    localparam int unsigned VECTOR_W = MV_W + 2,
    localparam int unsigned CAT_W = 5,
    // header and trailer of a slice packet, and the padding of its last byte
    localparam int unsigned PACKET_BITS = 128 + 7
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // the descriptor, the job and the mb info carry fields for other units
    input jv_desc_t desc_i,
    input logic     frame_begin_i,
    input logic     verdict_valid_i,
    input logic     verdict_reject_i,

    input logic      [LEN_LANES-1:0]             len_rd_valid_i,
    input logic      [LEN_LANES-1:0]             len_rd_dflt_i,
    input jv_table_e [LEN_LANES-1:0]             len_rd_table_i,
    input logic      [LEN_LANES-1:0][ SYM_W-1:0] len_rd_symbol_i,
    input logic      [LEN_LANES-1:0][CLEN_W-1:0] len_rd_len_i,

    input logic [BUDGET_W-1:0] fb_current_i,
    input logic [BUDGET_W-1:0] fb_default_i,

    input logic                             cand_valid_i,
    input logic                             cand_ready_i,
    input jv_job_t                          cand_job_i,
    input logic           [ MCU_BITS_W-1:0] cand_inter_bits_i,
    input logic           [ MCU_BITS_W-1:0] cand_intra_bits_i,
    input logic           [ MCU_BITS_W-1:0] cand_fb_bits_i,
    input jv_intra_mode_e [LUMA_BLOCKS-1:0] cand_modes_i,

    input logic         commit_valid_i,
    input logic         commit_ready_i,
    input jv_mcu_info_t commit_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic                slice_bits_valid_i,
    input logic [RESULT_W-1:0] slice_bits_i
);

  // code lengths answered to the decision's own look-ups
  logic [LEN_LAT-1:0][LEN_LANES-1:0] lane_valid_q;
  logic [LEN_LAT-1:0][LEN_LANES-1:0] lane_dflt_q;
  jv_table_e [LEN_LAT-1:0][LEN_LANES-1:0] lane_table_q;
  logic [LEN_LAT-1:0][LEN_LANES-1:0][SYM_W-1:0] lane_symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q[0] <= len_rd_valid_i;
      for (int k = 1; k < LEN_LAT; k++) begin
        lane_valid_q[k] <= lane_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lane_dflt_q[0]   <= len_rd_dflt_i;
    lane_table_q[0]  <= len_rd_table_i;
    lane_symbol_q[0] <= len_rd_symbol_i;
    for (int k = 1; k < LEN_LAT; k++) begin
      lane_dflt_q[k]   <= lane_dflt_q[k-1];
      lane_table_q[k]  <= lane_table_q[k-1];
      lane_symbol_q[k] <= lane_symbol_q[k-1];
    end
  end

  // side table answers of both sets
  logic [LEN_LANES-1:0] answer_dflt;
  logic [LEN_LANES-1:0][SYM_W-1:0] answer_symbol;
  logic [LEN_LANES-1:0] answer_side;

  always_comb begin
    for (int i = 0; i < LEN_LANES; i++) begin
      answer_dflt[i] = lane_dflt_q[LEN_LAT-1][i];
      answer_symbol[i] = lane_symbol_q[LEN_LAT-1][i];
      answer_side[i] = lane_valid_q[LEN_LAT-1][i] && lane_table_q[LEN_LAT-1][i] == TBL_SIDE &&
          answer_symbol[i] < SYM_W'(SIDE_USED);
    end
  end

  logic [SETS-1:0][SIDE_USED-1:0][CLEN_W-1:0] side_q;
  logic [SETS-1:0][SIDE_USED-1:0] side_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_seen_q <= '0;
    end else if (frame_begin_i) begin
      side_seen_q <= '0;
    end else begin
      for (int i = 0; i < LEN_LANES; i++) begin
        if (answer_side[i]) begin
          side_seen_q[answer_dflt[i]][SIDE_W'(answer_symbol[i])] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < LEN_LANES; i++) begin
      if (answer_side[i]) begin
        side_q[answer_dflt[i]][SIDE_W'(answer_symbol[i])] <= len_rd_len_i[i];
      end
    end
  end

  // accepted link frame
  logic frame_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
    end else if (frame_begin_i) begin
      frame_open_q <= 1'b0;
    end else if (verdict_valid_i) begin
      frame_open_q <= !verdict_reject_i && desc_i.mode == MODE_LINK;
    end
  end

  // the mb in hand, from its candidates to its commit
  logic accept;
  logic commit;
  // verilator lint_off UNUSEDSIGNAL
  jv_job_t job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [MCU_BITS_W-1:0] inter_bits_q;
  logic [MCU_BITS_W-1:0] intra_bits_q;
  logic [MCU_BITS_W-1:0] fb_bits_q;
  jv_intra_mode_e [LUMA_BLOCKS-1:0] modes_q;

  assign accept = cand_valid_i && cand_ready_i;
  assign commit = commit_valid_i && commit_ready_i;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q <= cand_job_i;
      inter_bits_q <= cand_inter_bits_i;
      intra_bits_q <= cand_intra_bits_i;
      fb_bits_q <= cand_fb_bits_i;
      modes_q <= cand_modes_i;
    end
  end

  // vector predictor, the previous mb of the row when it was inter
  logic prev_inter_q;
  logic signed [VECTOR_W-1:0] prev_mv_x_q;
  logic signed [VECTOR_W-1:0] prev_mv_y_q;
  logic signed [VECTOR_W-1:0] mvd_x;
  logic signed [VECTOR_W-1:0] mvd_y;

  assign mvd_x = VECTOR_W'(job_q.mv_x) - (prev_inter_q && job_q.mcu_x != '0 ? prev_mv_x_q : '0);
  assign mvd_y = VECTOR_W'(job_q.mv_y) - (prev_inter_q && job_q.mcu_x != '0 ? prev_mv_y_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_inter_q <= 1'b0;
      prev_mv_x_q  <= '0;
      prev_mv_y_q  <= '0;
    end else if (commit && commit_i.kind != MCU_ABORT) begin
      prev_inter_q <= commit_i.kind == MCU_CODED && commit_i.mb_type == MB_INTER;
      prev_mv_x_q  <= VECTOR_W'(job_q.mv_x);
      prev_mv_y_q  <= VECTOR_W'(job_q.mv_y);
    end
  end

  // bit length of a magnitude
  function automatic logic [CAT_W-1:0] category(logic signed [VECTOR_W-1:0] value);
    logic [VECTOR_W-1:0] magnitude;
    logic [CAT_W-1:0] size;
    magnitude = value < 0 ? VECTOR_W'(-value) : VECTOR_W'(value);
    size = '0;
    for (int c = 1; c < VECTOR_W; c++) begin
      if (magnitude >= (VECTOR_W'(1) << (c - 1))) begin
        size = CAT_W'(c);
      end
    end
    return size;
  endfunction

  // side symbols of the committed mb
  logic set;
  logic [CAT_W-1:0] cat_x;
  logic [CAT_W-1:0] cat_y;
  logic [SIDE_W-1:0] type_symbol;
  logic [SIDE_W-1:0] mvd_x_symbol;
  logic [SIDE_W-1:0] mvd_y_symbol;
  logic [LUMA_BLOCKS-1:0][SIDE_W-1:0] mode_symbol;

  assign set = commit_i.dflt_set;
  assign cat_x = category(mvd_x);
  assign cat_y = category(mvd_y);
  assign type_symbol = SIDE_W'(SIDE_TYPE_BASE) + SIDE_W'(commit_i.mb_type);
  assign mvd_x_symbol = SIDE_W'(SIDE_MVD_BASE) + SIDE_W'(cat_x);
  assign mvd_y_symbol = SIDE_W'(SIDE_MVD_BASE) + SIDE_W'(cat_y);

  always_comb begin
    for (int b = 0; b < LUMA_BLOCKS; b++) begin
      mode_symbol[b] = SIDE_W'(SIDE_MODE_BASE) + SIDE_W'(modes_q[b]);
    end
  end

  // exact bits b of the committed mb from the code lengths of its slice's set
  logic [SUM_W-1:0] bits;
  logic lengths_seen;

  always_comb begin
    bits = SUM_W'(side_q[set][type_symbol]);
    lengths_seen = side_seen_q[set][type_symbol];
    unique case (commit_i.mb_type)
      MB_SKIP: bits = bits;
      MB_INTER: begin
        bits = bits + SUM_W'(side_q[set][mvd_x_symbol]) + SUM_W'(cat_x) +
            SUM_W'(side_q[set][mvd_y_symbol]) + SUM_W'(cat_y) + SUM_W'(inter_bits_q);
        lengths_seen = lengths_seen && side_seen_q[set][mvd_x_symbol] &&
            side_seen_q[set][mvd_y_symbol];
      end
      MB_INTRA: begin
        bits = bits + SUM_W'(intra_bits_q);
        for (int b = 0; b < LUMA_BLOCKS; b++) begin
          bits = bits + SUM_W'(side_q[set][mode_symbol[b]]);
          lengths_seen = lengths_seen && side_seen_q[set][mode_symbol[b]];
        end
      end
      default: bits = bits + SUM_W'(fb_bits_q);
    endcase
  end

  // guard state of the open slice: U, n, B and the slice's set
  logic [SUM_W-1:0] used_q;
  logic [SUM_W-1:0] left_q;
  logic signed [SUM_W-1:0] budget_q;
  logic slice_set_q;
  logic [MCU_W-1:0] slice_rows;
  logic [SUM_W-1:0] used;
  logic [SUM_W-1:0] left;
  logic [SUM_W-1:0] fallback_bound;
  logic signed [SUM_W-1:0] slice_budget;
  logic signed [SUM_W-1:0] need;
  logic signed [SUM_W-1:0] slice_used;
  logic counted;

  assign slice_rows = desc_i.mcu_rows - job_q.mcu_y < desc_i.rows_per_slice ?
      desc_i.mcu_rows - job_q.mcu_y : desc_i.rows_per_slice;
  assign used = job_q.first_in_slice ? '0 : used_q;
  assign left = job_q.first_in_slice ? SUM_W'(slice_rows) * SUM_W'(desc_i.mcu_cols) : left_q;
  assign fallback_bound = SUM_W'(set ? fb_default_i : fb_current_i);
  assign slice_budget = $signed(SUM_W'(desc_i.budget) - SUM_W'(PACKET_BITS));
  assign need = $signed(used + bits + (left - SUM_W'(1)) * fallback_bound);
  assign slice_used = $signed(used_q);
  assign counted = commit && frame_open_q && commit_i.kind != MCU_ABORT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      left_q <= '0;
      budget_q <= '0;
      slice_set_q <= 1'b0;
    end else if (counted) begin
      used_q <= used + bits;
      left_q <= left - SUM_W'(1);
      budget_q <= slice_budget;
      slice_set_q <= set;
    end
  end

  // conditions checked at each commit and at each slice end
  logic fits;
  logic same_set;
  logic in_count;
  logic fallback_fits;
  logic vector_match;
  logic slice_bits_match;

  assign fits = need <= slice_budget;
  assign same_set = job_q.first_in_slice || set == slice_set_q;
  assign in_count = left != '0 && (left == SUM_W'(1)) == job_q.last_in_slice;
  assign fallback_fits = commit_i.mb_type != MB_FALLBACK || bits <= fallback_bound;
  assign vector_match = commit_i.kind != MCU_CODED || commit_i.mb_type != MB_INTER ||
      (VECTOR_W'(commit_i.mvd_x) == mvd_x && VECTOR_W'(commit_i.mvd_y) == mvd_y);
  assign slice_bits_match = SUM_W'(slice_bits_i) == used_q && slice_used <= budget_q;

  // every mb fits U + b + (n - 1) F <= B, so no slice packet exceeds BUDGET
  `JV_CHECK(budget_a, !counted || fits)

  // a link mb is never a fill mb
  `JV_CHECK(kind_a, !counted || commit_i.kind != MCU_FILL)

  // one set per slice, and no more mbs than the slice holds
  `JV_CHECK(slice_set_a, !counted || same_set)
  `JV_CHECK(slice_count_a, !counted || in_count)

  // b is priced from code lengths read in this frame, and F bounds every fallback mb
  `JV_CHECK(lengths_seen_a, !counted || lengths_seen)
  `JV_CHECK(fallback_bound_a, !counted || fallback_fits)

  // the vector difference against the predictor
  `JV_CHECK(mvd_a, !counted || vector_match)

  // SLICE_BITS is U at the end of the slice
  `JV_CHECK(slice_bits_a, !slice_bits_valid_i || !frame_open_q || slice_bits_match)

endmodule

`undef JV_CHECK

bind jv_md_decide jv_md_decide_check u_decide_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .desc_i            (desc_i),
    .frame_begin_i     (frame_begin_i),
    .verdict_valid_i   (verdict_valid_i),
    .verdict_reject_i  (verdict_reject_i),
    .len_rd_valid_i    (len_rd_valid_o),
    .len_rd_dflt_i     (len_rd_dflt_o),
    .len_rd_table_i    (len_rd_table_o),
    .len_rd_symbol_i   (len_rd_symbol_o),
    .len_rd_len_i      (len_rd_len_i),
    .fb_current_i      (fb_current_i),
    .fb_default_i      (fb_default_i),
    .cand_valid_i      (cand_valid_i),
    .cand_ready_i      (cand_ready_o),
    .cand_job_i        (cand_job_i),
    .cand_inter_bits_i (cand_inter_bits_i),
    .cand_intra_bits_i (cand_intra_bits_i),
    .cand_fb_bits_i    (cand_fb_bits_i),
    .cand_modes_i      (cand_modes_i),
    .commit_valid_i    (cs_commit_valid_o),
    .commit_ready_i    (cs_commit_ready_i),
    .commit_i          (cs_commit_o),
    .slice_bits_valid_i(slice_bits_valid_o),
    .slice_bits_i      (slice_bits_o)
);

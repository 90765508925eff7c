`include "jv_assert.svh"

module jv_md_guard
  import jv_pkg::*;
  import jv_sym_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared descriptor also carries fields for other units
    input  jv_desc_t                                               desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                   frame_begin_i,
    input  logic                                                   qt_min_ok_i,
    output logic                                                   verdict_valid_o,
    output logic                                                   verdict_reject_o,
    output logic                                                   frame_ok_o,
    output logic                                                   fb_bound_valid_o,
    output logic         [  BUDGET_W-1:0]                          fb_bound_o,
    output logic                                                   lanes_active_o,
    output logic         [ LEN_LANES-1:0]                          len_rd_valid_o,
    output logic         [ LEN_LANES-1:0]                          len_rd_dflt_o,
    output jv_table_e    [ LEN_LANES-1:0]                          len_rd_table_o,
    output logic         [ LEN_LANES-1:0][  SYM_W-1:0]             len_rd_symbol_o,
    input  logic         [ LEN_LANES-1:0][ CLEN_W-1:0]             len_rd_len_i,
    output logic         [           1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len_o,
    output logic         [           1:0][ CLEN_W-1:0]             eob_len_o,
    output logic         [           1:0][ CLEN_W-1:0]             zrl_len_o,
    output logic         [MCU_BITS_W-1:0]                          fill_bits_o,
    output logic         [  BUDGET_W-1:0]                          fb_current_o,
    output logic         [  BUDGET_W-1:0]                          fb_default_o,
    input  logic                                                   res_valid_i,
    output logic                                                   res_ready_o,
    input  jv_job_t                                                res_job_i,
    input  logic         [MCU_BITS_W-1:0]                          res_coded_i,
    input  logic         [MCU_BITS_W-1:0]                          res_fallback_i,
    input  logic                                                   pk_mcu_done_i,
    input  logic         [  BUDGET_W-1:0]                          pk_data_bits_i,
    output logic                                                   cs_commit_valid_o,
    input  logic                                                   cs_commit_ready_i,
    input  logic                                                   slot_pass_i,
    output jv_mcu_info_t                                           cs_commit_o,
    output logic                                                   slice_bits_valid_o,
    output logic         [  RESULT_W-1:0]                          slice_bits_o,
    output logic                                                   ev_reject_o,
    output logic                                                   ev_fallback_o,
    output logic                                                   busy_o
);

  localparam int unsigned SETS = 2;
  localparam int unsigned READ_STEPS = 14;
  localparam int unsigned SET_STEPS = READ_STEPS / SETS;
  localparam int unsigned DC_STEPS = DC_SYMS / LEN_LANES;
  localparam int unsigned RESULT_DELAY = LEN_LAT + 1;
  localparam int unsigned STEP_MAX = READ_STEPS + RESULT_DELAY;
  localparam int unsigned STEP_SUM = STEP_MAX + 1;
  localparam int unsigned STEP_BOUND = STEP_SUM + 1;
  localparam int unsigned STEP_ROWS = STEP_BOUND + 1;
  localparam int unsigned STEP_COUNT = STEP_ROWS + 1;
  localparam int unsigned STEP_COST = STEP_COUNT + 1;
  localparam int unsigned STEP_TOTAL = STEP_COST + 1;
  localparam int unsigned STEP_VERDICT = STEP_TOTAL + 1;
  localparam int unsigned STEP_W = $clog2(STEP_VERDICT + 1);
  localparam int unsigned BLOCK_BOUND_W = 7;
  localparam int unsigned FB_W = 11;
  localparam int unsigned WIDE_W = 36;
  localparam int unsigned ROWS_W = MCU_W;
  localparam int unsigned COUNT_W = MCU_IDX_W;
  localparam int unsigned REPORT_LAG = 2;
  localparam int unsigned INDEX_W = $clog2(REPORT_LAG + 1);
  localparam int unsigned FLIGHT_W = 3;

  typedef enum logic [3:0] {
    G_IDLE,
    G_SLICE_ROWS,
    G_SLICE_COUNT,
    G_SLICE_BOUND,
    G_SLICE_NEXT,
    G_WAIT,
    G_SUM,
    G_TEST,
    G_DECIDE,
    G_COMMIT
  } guard_state_e;

  // blocks of each kind per mcu
  function automatic logic [2:0] luma_blocks(jv_chroma_e chroma);
    logic [2:0] blocks;
    unique case (chroma)
      CF_420:  blocks = 3'd4;
      CF_422:  blocks = 3'd2;
      default: blocks = 3'd1;
    endcase
    return blocks;
  endfunction

  function automatic logic [2:0] chroma_blocks(jv_chroma_e chroma);
    return chroma == CF_GRAY ? 3'd0 : 3'd2;
  endfunction

  function automatic logic [FB_W-1:0] times_blocks(logic [BLOCK_BOUND_W-1:0] value,
                                                   logic [2:0] blocks);
    logic [FB_W-1:0] sum;
    sum = '0;
    if (blocks[0]) begin
      sum = sum + FB_W'(value);
    end
    if (blocks[1]) begin
      sum = sum + FB_W'({value, 1'b0});
    end
    if (blocks[2]) begin
      sum = sum + FB_W'({value, 2'b0});
    end
    return sum;
  endfunction

  // frame-start check sequence
  logic [STEP_W-1:0] step_q;
  logic checking_q;
  logic frame_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
      step_q <= '0;
    end else if (frame_begin_i) begin
      checking_q <= 1'b1;
      step_q <= '0;
    end else if (checking_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == STEP_W'(STEP_VERDICT)) begin
        checking_q <= 1'b0;
      end
    end
  end

  // length requests, the current set then the default set
  logic [LEN_LANES-1:0] rd_valid_q;
  logic [LEN_LANES-1:0] rd_dflt_q;
  jv_table_e [LEN_LANES-1:0] rd_table_q;
  logic [LEN_LANES-1:0][SYM_W-1:0] rd_symbol_q;
  logic request;
  logic request_dflt;
  logic [STEP_W-1:0] request_step;
  logic [STEP_W-1:0] request_group;

  assign request = checking_q && step_q < STEP_W'(READ_STEPS);
  assign request_dflt = step_q >= STEP_W'(SET_STEPS);
  assign request_step = request_dflt ? step_q - STEP_W'(SET_STEPS) : step_q;
  assign request_group = request_step < STEP_W'(DC_STEPS) ? request_step
      : request_step - STEP_W'(DC_STEPS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= request ? '1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request) begin
      for (int i = 0; i < LEN_LANES; i++) begin
        rd_dflt_q[i]   <= request_dflt;
        rd_symbol_q[i] <= SYM_W'(request_group * LEN_LANES + i);
        if (request_step < STEP_W'(DC_STEPS)) begin
          rd_table_q[i] <= TBL_DC_LUMA;
        end else if (request_step < STEP_W'(2 * DC_STEPS)) begin
          rd_table_q[i] <= TBL_DC_CHROMA;
        end else if (request_dflt && i[1]) begin
          rd_dflt_q[i]   <= !i[0];
          rd_table_q[i]  <= TBL_SIDE;
          rd_symbol_q[i] <= SIDE_TYPE_BASE + SYM_W'(MB_FALLBACK);
        end else begin
          rd_table_q[i]  <= i[0] ? TBL_AC_CHROMA : TBL_AC_LUMA;
          rd_symbol_q[i] <= i[1] ? SYM_ZRL : SYM_EOB;
        end
      end
    end
  end

  assign len_rd_valid_o  = rd_valid_q;
  assign len_rd_dflt_o   = rd_dflt_q;
  assign len_rd_table_o  = rd_table_q;
  assign len_rd_symbol_o = rd_symbol_q;
  assign lanes_active_o  = checking_q && step_q != '0 && step_q <= STEP_W'(READ_STEPS);

  // returned lengths
  logic [1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len_q;
  logic [SETS-1:0][1:0][CLEN_W-1:0] eob_len_q;
  logic [1:0][CLEN_W-1:0] zrl_len_q;
  logic [SETS-1:0][CLEN_W-1:0] type_len_q;
  logic [SETS-1:0][1:0][BLOCK_BOUND_W-1:0] dc_max_q;
  logic result;
  logic result_dflt;
  logic [STEP_W-1:0] result_step;
  logic [STEP_W-1:0] result_index;
  logic result_chroma;
  logic [STEP_W-1:0] result_group;
  logic [BLOCK_BOUND_W-1:0] group_max;

  assign result = checking_q && step_q >= STEP_W'(RESULT_DELAY) && step_q < STEP_W'(STEP_MAX);
  assign result_index = step_q - STEP_W'(RESULT_DELAY);
  assign result_dflt = result_index >= STEP_W'(SET_STEPS);
  assign result_step = result_dflt ? result_index - STEP_W'(SET_STEPS) : result_index;
  assign result_chroma = result_step >= STEP_W'(DC_STEPS);
  assign result_group = result_chroma ? result_step - STEP_W'(DC_STEPS) : result_step;

  // largest dc code plus category among the four lanes
  always_comb begin
    logic [1:0][BLOCK_BOUND_W-1:0] pair_max;
    logic [LEN_LANES-1:0][BLOCK_BOUND_W-1:0] cost;
    for (int i = 0; i < LEN_LANES; i++) begin
      cost[i] = BLOCK_BOUND_W'(len_rd_len_i[i]) + BLOCK_BOUND_W'(result_group * LEN_LANES + i);
    end
    for (int i = 0; i < 2; i++) begin
      pair_max[i] = cost[2*i] > cost[2*i+1] ? cost[2*i] : cost[2*i+1];
    end
    group_max = pair_max[0] > pair_max[1] ? pair_max[0] : pair_max[1];
  end

  always_ff @(posedge clk_i) begin
    if (result) begin
      if (result_step < STEP_W'(2 * DC_STEPS)) begin
        for (int i = 0; i < LEN_LANES; i++) begin
          if (!result_dflt) begin
            dc_len_q[result_chroma][result_group*LEN_LANES+i] <= len_rd_len_i[i];
          end
        end
        if (result_group == '0 || group_max > dc_max_q[result_dflt][result_chroma]) begin
          dc_max_q[result_dflt][result_chroma] <= group_max;
        end
      end else begin
        eob_len_q[result_dflt] <= {len_rd_len_i[1], len_rd_len_i[0]};
        if (!result_dflt) begin
          zrl_len_q <= {len_rd_len_i[3], len_rd_len_i[2]};
        end else begin
          type_len_q <= {len_rd_len_i[2], len_rd_len_i[3]};
        end
      end
    end
  end

  assign dc_len_o  = dc_len_q;
  assign eob_len_o = eob_len_q[0];
  assign zrl_len_o = zrl_len_q;

  // fallback bound of each set
  logic [SETS-1:0][1:0][BLOCK_BOUND_W-1:0] block_bound_q;
  logic [1:0][BLOCK_BOUND_W-1:0] fill_block_q;
  logic [SETS-1:0][FB_W-1:0] mcu_bound_q;
  logic [MCU_BITS_W-1:0] fill_bits_q;
  logic [SETS-1:0][FB_W-1:0] fb_q;

  // a link macroblock has the 4:2:0 blocks whatever CHROMA says
  jv_chroma_e block_format;

  assign block_format = desc_i.mode == MODE_LINK ? CF_420 : desc_i.chroma;

  always_ff @(posedge clk_i) begin
    if (checking_q && step_q == STEP_W'(STEP_MAX)) begin
      for (int set = 0; set < SETS; set++) begin
        for (int table_index = 0; table_index < 2; table_index++) begin
          block_bound_q[set][table_index] <= dc_max_q[set][table_index] +
              BLOCK_BOUND_W'(eob_len_q[set][table_index]);
        end
      end
      for (int table_index = 0; table_index < 2; table_index++) begin
        fill_block_q[table_index] <= BLOCK_BOUND_W'(dc_len_q[table_index][0]) +
            BLOCK_BOUND_W'(eob_len_q[0][table_index]);
      end
    end
    if (checking_q && step_q == STEP_W'(STEP_SUM)) begin
      for (int set = 0; set < SETS; set++) begin
        mcu_bound_q[set] <= times_blocks(block_bound_q[set][0], luma_blocks(block_format)) +
            times_blocks(block_bound_q[set][1], chroma_blocks(block_format));
      end
      fill_bits_q <= MCU_BITS_W'(times_blocks(
          fill_block_q[0], luma_blocks(block_format)
      )) + MCU_BITS_W'(times_blocks(
          fill_block_q[1], chroma_blocks(block_format)
      ));
    end
    if (checking_q && step_q == STEP_W'(STEP_BOUND)) begin
      for (int set = 0; set < SETS; set++) begin
        if (desc_i.mode == MODE_LINK) begin
          fb_q[set] <= mcu_bound_q[set] + FB_W'(type_len_q[set]);
        end else begin
          fb_q[set] <= mcu_bound_q[set] + ((mcu_bound_q[set] + FB_W'(7)) & ~FB_W'(7));
        end
      end
    end
  end

  assign fill_bits_o  = fill_bits_q;
  assign fb_current_o = BUDGET_W'(fb_q[0]);
  assign fb_default_o = BUDGET_W'(fb_q[1]);

  // budget check of the largest slice
  logic [FB_W-1:0] fb_max_q;
  logic [ROWS_W-1:0] rows_max_q;
  logic [COUNT_W-1:0] count_max_q;
  logic [WIDE_W-1:0] overhead_max_q;
  logic [WIDE_W-1:0] cost_q;
  logic [WIDE_W-1:0] need_q;
  logic geometry_bad_q;
  logic reject;

  always_ff @(posedge clk_i) begin
    if (checking_q && step_q == STEP_W'(STEP_ROWS)) begin
      fb_max_q <= fb_q[0] > fb_q[1] ? fb_q[0] : fb_q[1];
      rows_max_q <= desc_i.rows_per_slice < desc_i.mcu_rows ? desc_i.rows_per_slice
          : desc_i.mcu_rows;
      geometry_bad_q <= desc_i.width == '0 || desc_i.width > DIM_W'(MAX_WIDTH) ||
          desc_i.height == '0 || desc_i.height > DIM_W'(MAX_HEIGHT) ||
          desc_i.rows_per_slice == '0 || (desc_i.mode == MODE_LINK &&
          (desc_i.chroma != CF_420 || !qt_min_ok_i));
    end
    if (checking_q && step_q == STEP_W'(STEP_COUNT)) begin
      count_max_q <= COUNT_W'(rows_max_q) * COUNT_W'(desc_i.mcu_cols);
      overhead_max_q <= desc_i.mode == MODE_LINK ? WIDE_W'(LINK_OVERHEAD_BITS)
          : WIDE_W'({rows_max_q, 5'b0}) - WIDE_W'(rows_max_q);
    end
    if (checking_q && step_q == STEP_W'(STEP_COST)) begin
      cost_q <= WIDE_W'(count_max_q) * WIDE_W'(fb_max_q);
    end
    if (checking_q && step_q == STEP_W'(STEP_TOTAL)) begin
      need_q <= cost_q + overhead_max_q;
    end
  end

  assign reject = geometry_bad_q || WIDE_W'(desc_i.budget) < need_q;

  logic verdict_q;
  logic reject_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q  <= 1'b0;
      reject_q   <= 1'b0;
      frame_ok_q <= 1'b0;
    end else begin
      verdict_q <= checking_q && step_q == STEP_W'(STEP_VERDICT);
      if (checking_q && step_q == STEP_W'(STEP_VERDICT)) begin
        reject_q   <= reject;
        frame_ok_q <= !reject;
      end
      if (frame_begin_i) begin
        frame_ok_q <= 1'b0;
      end
    end
  end

  assign verdict_valid_o = verdict_q;
  assign verdict_reject_o = verdict_q && reject_q;
  assign ev_reject_o = verdict_q && reject_q;
  assign fb_bound_valid_o = verdict_q;
  assign fb_bound_o = BUDGET_W'(fb_max_q);
  assign frame_ok_o = frame_ok_q;

  // packer reports, the last two are kept because MCU j - 1 may have been reported already
  logic [FLIGHT_W-1:0] in_flight_q;
  logic [BUDGET_W-1:0] report_last_q;
  logic [BUDGET_W-1:0] report_prev_q;
  logic commit;

  assign commit = cs_commit_valid_o && cs_commit_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (frame_begin_i) begin
      in_flight_q <= '0;
    end else if ((commit && cs_commit_o.kind != MCU_ABORT) != pk_mcu_done_i) begin
      in_flight_q <= pk_mcu_done_i ? in_flight_q - 1'b1 : in_flight_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pk_mcu_done_i) begin
      report_last_q <= pk_data_bits_i;
      report_prev_q <= report_last_q;
    end
  end

  // rate guard
  guard_state_e state_q;
  logic fill_q;
  logic [MCU_W-1:0] mcu_y_q;
  logic row_start_q;
  logic last_in_row_q;
  logic last_in_slice_q;
  logic last_in_frame_q;
  logic [MCU_BITS_W-1:0] coded_bits_q;
  logic [MCU_BITS_W-1:0] fallback_bits_q;
  logic [MCU_BITS_W:0] coded_allow_q;
  logic [MCU_BITS_W:0] fallback_allow_q;
  logic [ROWS_W-1:0] rows_q;
  logic [COUNT_W-1:0] count_q;
  logic [WIDE_W-1:0] overhead_q;
  logic signed [WIDE_W-1:0] budget_q;
  logic [WIDE_W-1:0] fb_left_q;
  logic [WIDE_W-1:0] fb_rest_q;
  logic [MCU_BITS_W:0] prev_allow_q;
  logic [INDEX_W-1:0] index_q;
  logic [RESULT_W-1:0] slice_bits_q;
  logic [WIDE_W-1:0] used_q;
  logic [WIDE_W-1:0] coded_need_q;
  logic [WIDE_W-1:0] forced_sum_q;
  logic [WIDE_W-1:0] coded_sum_q;
  logic forced_q;
  logic fits_q;
  jv_mcu_kind_e kind_q;
  logic commit_slot_q;
  logic [WIDE_W-1:0] committed;
  logic take;
  logic report_ready;

  // allowance, the bits plus one stuffed byte per byte they can complete
  function automatic logic [MCU_BITS_W:0] allowance(logic [MCU_BITS_W-1:0] bits);
    logic [MCU_BITS_W:0] bytes;
    bytes = ({1'b0, bits} + (MCU_BITS_W + 1)'(7)) & ~(MCU_BITS_W + 1)'(7);
    return {1'b0, bits} + bytes;
  endfunction

  assign take = state_q == G_IDLE && res_valid_i;
  assign res_ready_o = state_q == G_IDLE;
  assign report_ready = index_q < INDEX_W'(REPORT_LAG) || in_flight_q < FLIGHT_W'(REPORT_LAG);
  assign committed = index_q < INDEX_W'(REPORT_LAG) ? '0 :
      WIDE_W'(in_flight_q == '0 ? report_prev_q : report_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= G_IDLE;
      kind_q <= MCU_CODED;
      commit_slot_q <= 1'b0;
      index_q <= '0;
      prev_allow_q <= '0;
      slice_bits_q <= '0;
    end else begin
      unique case (state_q)
        G_IDLE: begin
          if (take) begin
            if (res_job_i.kind == JOB_ABORT) begin
              kind_q  <= MCU_ABORT;
              state_q <= G_COMMIT;
            end else begin
              state_q <= res_job_i.first_in_slice ? G_SLICE_ROWS : G_WAIT;
            end
          end
        end
        G_SLICE_ROWS: begin
          index_q <= '0;
          prev_allow_q <= '0;
          slice_bits_q <= '0;
          state_q <= G_SLICE_COUNT;
        end
        G_SLICE_COUNT: state_q <= G_SLICE_BOUND;
        G_SLICE_BOUND: state_q <= G_SLICE_NEXT;
        G_SLICE_NEXT: state_q <= G_WAIT;
        G_WAIT: begin
          if (fill_q) begin
            state_q <= G_DECIDE;
          end else if (report_ready) begin
            state_q <= G_SUM;
          end
        end
        G_SUM: state_q <= G_TEST;
        G_TEST: state_q <= G_DECIDE;
        G_DECIDE: begin
          if (fill_q) begin
            kind_q <= MCU_FILL;
            prev_allow_q <= fallback_allow_q;
            slice_bits_q <= slice_bits_q + RESULT_W'(fallback_bits_q);
          end else if (!forced_q && fits_q) begin
            kind_q <= MCU_CODED;
            prev_allow_q <= coded_allow_q;
            slice_bits_q <= slice_bits_q + RESULT_W'(coded_bits_q);
          end else begin
            kind_q <= MCU_FALLBACK;
            prev_allow_q <= fallback_allow_q;
            slice_bits_q <= slice_bits_q + RESULT_W'(fallback_bits_q);
          end
          if (index_q != INDEX_W'(REPORT_LAG)) begin
            index_q <= index_q + 1'b1;
          end
          state_q <= G_COMMIT;
        end
        G_COMMIT: begin
          if (cs_commit_ready_i) begin
            commit_slot_q <= !commit_slot_q;
            state_q <= G_IDLE;
          end
        end
        default: state_q <= G_IDLE;
      endcase
      if (slot_pass_i) begin
        commit_slot_q <= !commit_slot_q;
      end
    end
  end

  // job flags that steer the guard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= 1'b0;
      last_in_slice_q <= 1'b0;
      forced_q <= 1'b0;
      fits_q <= 1'b0;
    end else begin
      if (take) begin
        fill_q <= res_job_i.kind == JOB_FILL;
        last_in_slice_q <= res_job_i.last_in_slice;
      end
      if (state_q == G_TEST) begin
        forced_q <= $signed(forced_sum_q) > budget_q;
        fits_q   <= $signed(coded_sum_q) <= budget_q;
      end
    end
  end

  // guard datapath, one wide add per stage
  always_ff @(posedge clk_i) begin
    if (take) begin
      mcu_y_q <= res_job_i.mcu_y;
      row_start_q <= res_job_i.mcu_x == '0;
      last_in_row_q <= res_job_i.last_in_row;
      last_in_frame_q <= res_job_i.last_in_frame;
      coded_bits_q <= res_coded_i;
      fallback_bits_q <= res_fallback_i;
      coded_allow_q <= allowance(res_coded_i);
      fallback_allow_q <= allowance(res_fallback_i);
    end
    if (state_q == G_SLICE_ROWS) begin
      rows_q <= desc_i.mcu_rows - mcu_y_q < desc_i.rows_per_slice ?
          desc_i.mcu_rows - mcu_y_q : desc_i.rows_per_slice;
    end
    if (state_q == G_SLICE_COUNT) begin
      count_q <= COUNT_W'(rows_q) * COUNT_W'(desc_i.mcu_cols);
      overhead_q <= WIDE_W'({rows_q, 5'b0}) - WIDE_W'(rows_q);
    end
    if (state_q == G_SLICE_BOUND) begin
      fb_left_q <= WIDE_W'(count_q) * WIDE_W'(fb_q[0]);
      budget_q  <= $signed(WIDE_W'(desc_i.budget)) - $signed(overhead_q);
    end
    if (state_q == G_SLICE_NEXT) begin
      fb_rest_q <= fb_left_q - WIDE_W'(fb_q[0]);
    end
    if (state_q == G_WAIT) begin
      used_q <= committed + WIDE_W'(prev_allow_q);
      coded_need_q <= WIDE_W'(coded_allow_q) + fb_rest_q;
    end
    if (state_q == G_SUM) begin
      forced_sum_q <= used_q + fb_left_q;
      coded_sum_q  <= used_q + coded_need_q;
    end
    if (state_q == G_DECIDE) begin
      fb_left_q <= fb_rest_q;
      fb_rest_q <= fb_rest_q - WIDE_W'(fb_q[0]);
    end
  end

  logic fallback_event_q;
  logic slice_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fallback_event_q <= 1'b0;
      slice_done_q <= 1'b0;
    end else begin
      fallback_event_q <= state_q == G_DECIDE && !fill_q && !(!forced_q && fits_q);
      slice_done_q <= commit && last_in_slice_q && kind_q != MCU_ABORT;
    end
  end

  assign cs_commit_valid_o = state_q == G_COMMIT;
  assign cs_commit_o = '{
          kind: kind_q,
          slot: commit_slot_q,
          mcu_y: mcu_y_q,
          dflt_set: 1'b0,
          first_in_slice: 1'b0,
          first_in_row: row_start_q,
          last_in_row: last_in_row_q,
          last_in_slice: last_in_slice_q,
          last_in_frame: last_in_frame_q,
          mb_type: MB_FALLBACK,
          mvd_x: '0,
          mvd_y: '0,
          modes: '{default: IM_DC}
      };
  assign slice_bits_valid_o = slice_done_q;
  assign slice_bits_o = slice_bits_q;
  assign ev_fallback_o = fallback_event_q;
  assign busy_o = state_q != G_IDLE;

  // checks
  `JV_ASSERT_HS(commit_hs_a, cs_commit_valid_o, cs_commit_ready_i, cs_commit_o)
  `JV_ASSERT_HS(result_hs_a, res_valid_i, res_ready_o, {res_job_i, res_coded_i, res_fallback_i})
  `JV_ASSERT_NEVER(report_underflow_a,
                   pk_mcu_done_i && in_flight_q == '0 && !(commit && cs_commit_o.kind != MCU_ABORT))
  `JV_ASSERT_NEVER(report_overflow_a, in_flight_q == '1 && commit)
  `JV_ASSERT_NEVER(begin_busy_a, frame_begin_i && state_q != G_IDLE)
  `JV_ASSERT_NEVER(job_unchecked_a, take && !frame_ok_q)
  `JV_ASSERT_NEVER(slot_pass_busy_a, slot_pass_i && state_q != G_IDLE)

endmodule

`include "jv_assert.svh"

module jv_md_count
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  jv_chroma_e                                            chroma_i,
    input  logic                                                  xfm_out_valid_i,
    input  logic        [           7:0][ COEF_W-1:0]             xfm_out_col_i,
    input  logic        [           2:0]                          xfm_out_u_i,
    input  jv_xfm_tag_t                                           xfm_out_tag_i,
    input  logic                                                  rx_slot_valid_i,
    input  logic                                                  rx_slot_i,
    output logic                                                  rx_done_o,
    output logic                                                  cs_wr_en_o,
    output logic                                                  cs_wr_slot_o,
    output logic        [     BLK_W-1:0]                          cs_wr_block_o,
    output logic        [           2:0]                          cs_wr_u_o,
    output logic        [           7:0][ COEF_W-1:0]             cs_wr_col_o,
    input  logic                                                  job_valid_i,
    input  jv_job_t                                               job_i,
    output logic                                                  job_pop_o,
    output logic        [ LEN_LANES-1:0]                          len_rd_valid_o,
    output jv_table_e   [ LEN_LANES-1:0]                          len_rd_table_o,
    output logic        [ LEN_LANES-1:0][  SYM_W-1:0]             len_rd_symbol_o,
    input  logic        [ LEN_LANES-1:0][ CLEN_W-1:0]             len_rd_len_i,
    input  logic        [           1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len_i,
    input  logic        [           1:0][ CLEN_W-1:0]             eob_len_i,
    input  logic        [           1:0][ CLEN_W-1:0]             zrl_len_i,
    input  logic        [MCU_BITS_W-1:0]                          fill_bits_i,
    output logic                                                  res_valid_o,
    input  logic                                                  res_ready_i,
    output jv_job_t                                               res_job_o,
    output logic        [MCU_BITS_W-1:0]                          res_coded_o,
    output logic        [MCU_BITS_W-1:0]                          res_fallback_o,
    output logic                                                  block_done_o,
    output logic                                                  busy_o
);

  localparam logic [2:0] LAST_U = 3'd7;

  typedef enum logic {
    CNT_RUN,
    CNT_DRAIN
  } cnt_state_e;

  typedef struct packed {
    logic              last_block;
    jv_comp_e          comp;
    logic [COEF_W-1:0] dc;
  } entry_t;

  // block receive
  logic rx_block_end;
  jv_comp_e rx_comp;
  logic rx_chroma;
  entry_t rx_info;

  assign rx_block_end = xfm_out_valid_i && xfm_out_u_i == LAST_U;
  assign rx_done_o = rx_block_end && xfm_out_tag_i.last_block;
  assign rx_comp = block_comp(chroma_i, xfm_out_tag_i.block);
  assign rx_chroma = rx_comp != COMP_Y;
  assign rx_info = '{last_block: xfm_out_tag_i.last_block, comp: rx_comp, dc: xfm_out_col_i[0]};

  // coefficient slot write
  logic wr_en_q;
  logic wr_slot_q;
  logic [BLK_W-1:0] wr_block_q;
  logic [2:0] wr_u_q;
  logic [7:0][COEF_W-1:0] wr_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= xfm_out_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (xfm_out_valid_i) begin
      wr_slot_q  <= rx_slot_i;
      wr_block_q <= xfm_out_tag_i.block;
      wr_u_q     <= xfm_out_u_i;
      wr_col_q   <= xfm_out_col_i;
    end
  end

  assign cs_wr_en_o = wr_en_q;
  assign cs_wr_slot_o = wr_slot_q;
  assign cs_wr_block_o = wr_block_q;
  assign cs_wr_u_o = wr_u_q;
  assign cs_wr_col_o = wr_col_q;

  // count state
  cnt_state_e state_q;
  logic started_q;
  logic [NUM_COMPONENTS-1:0][COEF_W-1:0] pred_q;
  logic [MCU_BITS_W-1:0] coded_acc_q;
  logic [MCU_BITS_W-1:0] fallback_acc_q;
  logic result_valid_q;
  logic pipe_busy;

  // block and group lanes
  logic entry_ready;
  logic entry_first;
  entry_t entry;
  logic step;
  logic block_end;
  logic [SIZE_W-1:0] dc_cat;
  logic fallback_valid;
  logic [MCU_BITS_W-1:0] fallback_bits;
  logic total_valid;
  logic [MCU_BITS_W-1:0] total;

  jv_md_lanes #(
      .DEPTH (DEPTH),
      .INFO_W($bits(entry_t))
  ) u_lanes (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .col_valid_i     (xfm_out_valid_i),
      .col_i           (xfm_out_col_i),
      .col_u_i         (xfm_out_u_i),
      .col_chroma_i    (rx_chroma),
      .col_info_i      (rx_info),
      .entry_ready_o   (entry_ready),
      .entry_first_o   (entry_first),
      .entry_info_o    (entry),
      .step_i          (step),
      .block_end_o     (block_end),
      .lane_dc_size_i  (dc_cat),
      .len_rd_valid_o  (len_rd_valid_o),
      .len_rd_table_o  (len_rd_table_o),
      .len_rd_symbol_o (len_rd_symbol_o),
      .len_rd_len_i    (len_rd_len_i),
      .dc_len_i        (dc_len_i),
      .eob_len_i       (eob_len_i),
      .zrl_len_i       (zrl_len_i),
      .fallback_valid_o(fallback_valid),
      .fallback_bits_o (fallback_bits),
      .total_valid_o   (total_valid),
      .total_o         (total),
      .busy_o          (pipe_busy)
  );

  // job dispatch
  logic head_mcu;
  logic row_start;
  logic take_other;
  logic result_free;

  assign head_mcu = job_valid_i && job_i.kind == JOB_MCU;
  assign row_start = job_i.mcu_x == '0;
  assign result_free = !result_valid_q || res_ready_i;
  assign step = state_q == CNT_RUN && head_mcu && entry_ready;
  assign take_other = state_q == CNT_RUN && job_valid_i && !head_mcu && !pipe_busy && result_free;

  // dc difference
  logic [NUM_COMPONENTS-1:0][COEF_W-1:0] pred;
  logic signed [DIFF_W-1:0] dc_diff;

  assign pred = !started_q && row_start ? '0 : pred_q;
  assign dc_diff = DIFF_W'($signed(entry.dc)) - DIFF_W'($signed(pred[entry.comp]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CNT_RUN;
      started_q <= 1'b0;
    end else begin
      if (step) begin
        started_q <= 1'b1;
      end
      if (block_end && entry.last_block) begin
        state_q <= CNT_DRAIN;
      end
      if (job_pop_o) begin
        state_q   <= CNT_RUN;
        started_q <= 1'b0;
      end
    end
  end

  // dc predictors, cleared at a row start also by fill jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_q <= '0;
    end else if (step && entry_first) begin
      pred_q <= pred;
      pred_q[entry.comp] <= entry.dc;
    end else if (take_other && row_start) begin
      pred_q <= '0;
    end
  end

  // dc difference registered for the lane stage
  logic signed [DIFF_W-1:0] lane_dc_diff_q;

  always_ff @(posedge clk_i) begin
    if (step) begin
      lane_dc_diff_q <= dc_diff;
    end
  end

  assign dc_cat = value_size(lane_dc_diff_q);

  // accumulation and result
  logic finish;
  jv_job_t result_job_q;
  logic [MCU_BITS_W-1:0] result_coded_q;
  logic [MCU_BITS_W-1:0] result_fallback_q;

  assign finish = state_q == CNT_DRAIN && !pipe_busy && result_free;
  assign job_pop_o = finish || take_other;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_acc_q <= '0;
      fallback_acc_q <= '0;
      result_valid_q <= 1'b0;
    end else begin
      if (total_valid) begin
        coded_acc_q <= coded_acc_q + total;
      end
      if (fallback_valid) begin
        fallback_acc_q <= fallback_acc_q + fallback_bits;
      end
      if (finish) begin
        coded_acc_q <= '0;
        fallback_acc_q <= '0;
      end
      if (job_pop_o) begin
        result_valid_q <= 1'b1;
      end else if (res_ready_i) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_pop_o) begin
      result_job_q <= job_i;
      result_coded_q <= '0;
      result_fallback_q <= '0;
      if (finish) begin
        result_coded_q <= coded_acc_q;
        result_fallback_q <= fallback_acc_q;
      end else if (job_i.kind == JOB_FILL) begin
        result_coded_q <= fill_bits_i;
        result_fallback_q <= fill_bits_i;
      end
    end
  end

  assign res_valid_o = result_valid_q;
  assign res_job_o = result_job_q;
  assign res_coded_o = result_coded_q;
  assign res_fallback_o = result_fallback_q;
  assign block_done_o = block_end;
  assign busy_o = state_q != CNT_RUN || pipe_busy || result_valid_q;

  // checks
  `JV_ASSERT_HS(result_hs_a, res_valid_o, res_ready_i, {res_job_o, res_coded_o, res_fallback_o})
  `JV_ASSERT_NEVER(rx_orphan_a, xfm_out_valid_i && !rx_slot_valid_i)
  `JV_ASSERT(column_tag_a, xfm_out_valid_i && xfm_out_u_i != '0 |-> $stable(xfm_out_tag_i))
  `JV_ASSERT_NEVER(
      last_block_a,
      rx_block_end && xfm_out_tag_i.last_block != (xfm_out_tag_i.block == blocks_per_mcu(chroma_i
      ) - 1'b1))
  `JV_ASSERT_NEVER(pipe_overrun_a, step && state_q != CNT_RUN)

endmodule

`include "jv_assert.svh"

module jv_md_bits
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  col_valid_i,
    input  logic        [           7:0][ COEF_W-1:0]             col_i,
    input  logic        [           2:0]                          col_u_i,
    input  jv_xfm_tag_t                                           col_tag_i,
    output logic        [ LEN_LANES-1:0]                          len_rd_valid_o,
    output jv_table_e   [ LEN_LANES-1:0]                          len_rd_table_o,
    output logic        [ LEN_LANES-1:0][  SYM_W-1:0]             len_rd_symbol_o,
    input  logic        [ LEN_LANES-1:0][ CLEN_W-1:0]             len_rd_len_i,
    input  logic        [           1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len_i,
    input  logic        [           1:0][ CLEN_W-1:0]             eob_len_i,
    input  logic        [           1:0][ CLEN_W-1:0]             zrl_len_i,
    output logic                                                  block_done_o,
    output logic                                                  res_valid_o,
    output jv_cand_e                                              res_cand_o,
    output logic        [MCU_BITS_W-1:0]                          res_bits_o,
    output logic                                                  busy_o
);

  // a group's total follows its step by this many cycles
  localparam int unsigned CARRY = LEN_LAT + 3;

  typedef struct packed {
    jv_cand_e          cand;
    logic [SIZE_W-1:0] dc_size;
  } entry_t;

  typedef struct packed {
    logic     last;
    jv_cand_e cand;
  } carry_t;

  // block and group lanes
  entry_t col_info;
  logic step;
  entry_t entry;
  logic block_end;
  logic [SIZE_W-1:0] lane_dc_size_q;
  logic total_valid;
  logic [MCU_BITS_W-1:0] total;
  logic lanes_busy;

  assign col_info = '{cand: col_tag_i.cand, dc_size: value_size(DIFF_W'($signed(col_i[0])))};

  jv_md_lanes #(
      .DEPTH (DEPTH),
      .INFO_W($bits(entry_t))
  ) u_lanes (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .col_valid_i     (col_valid_i),
      .col_i           (col_i),
      .col_u_i         (col_u_i),
      .col_chroma_i    (col_tag_i.chroma),
      .col_info_i      (col_info),
      .entry_ready_o   (step),
      .entry_info_o    (entry),
      .step_i          (step),
      .block_end_o     (block_end),
      .lane_dc_size_i  (lane_dc_size_q),
      .len_rd_valid_o  (len_rd_valid_o),
      .len_rd_table_o  (len_rd_table_o),
      .len_rd_symbol_o (len_rd_symbol_o),
      .len_rd_len_i    (len_rd_len_i),
      .dc_len_i        (dc_len_i),
      .eob_len_i       (eob_len_i),
      .zrl_len_i       (zrl_len_i),
      .total_valid_o   (total_valid),
      .total_o         (total),
      .busy_o          (lanes_busy),
      // verilator lint_off PINCONNECTEMPTY
      // the link candidates keep no dc predictor and no fallback count
      .entry_first_o   (),
      .fallback_valid_o(),
      .fallback_bits_o ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // the dc is coded directly, not as a difference
  always_ff @(posedge clk_i) begin
    if (step) begin
      lane_dc_size_q <= entry.dc_size;
    end
  end

  // candidate and block end, carried alongside the group
  carry_t carry_q[CARRY];
  logic total_last;
  jv_cand_e total_cand;

  always_ff @(posedge clk_i) begin
    carry_q[0] <= '{last: block_end, cand: entry.cand};
    for (int i = 1; i < CARRY; i++) begin
      carry_q[i] <= carry_q[i-1];
    end
  end

  assign total_last = carry_q[CARRY-1].last;
  assign total_cand = carry_q[CARRY-1].cand;

  // block sum
  logic [MCU_BITS_W-1:0] acc_q;
  logic [MCU_BITS_W-1:0] block_sum;
  logic result_valid_q;
  jv_cand_e result_cand_q;
  logic [MCU_BITS_W-1:0] result_bits_q;

  assign block_sum = acc_q + total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= total_valid && total_last;
      if (total_valid) begin
        acc_q <= total_last ? '0 : block_sum;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (total_valid && total_last) begin
      result_cand_q <= total_cand;
      result_bits_q <= block_sum;
    end
  end

  assign res_valid_o = result_valid_q;
  assign res_cand_o = result_cand_q;
  assign res_bits_o = result_bits_q;
  assign block_done_o = block_end;
  // a stored block is always the next to count, so step stands for any full entry
  assign busy_o = step || lanes_busy || result_valid_q;

  // checks
  `JV_ASSERT(column_tag_a, col_valid_i && col_u_i != '0 |-> $stable(col_tag_i))
  `JV_ASSERT_NEVER(counted_cand_a,
                   col_valid_i && col_tag_i.cand != CAND_INTER && col_tag_i.cand != CAND_INTRA)

endmodule

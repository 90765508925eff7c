`include "jv_assert.svh"

module jv_xfm
  import jv_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    input  logic        [7:0][RESID_W-1:0] in_row_i,
    input  jv_xfm_tag_t                    in_tag_i,
    output logic                           out_valid_o,
    output logic        [7:0][ COEF_W-1:0] out_col_o,
    output logic        [2:0]              out_u_o,
    output jv_xfm_tag_t                    out_tag_o,
    output logic                           inv_valid_o,
    output logic        [7:0][  INV_W-1:0] inv_row_o,
    output logic        [2:0]              inv_y_o,
    output jv_xfm_tag_t                    inv_tag_o,
    output logic                           rcp_rd_en_o,
    output logic                           rcp_rd_table_o,
    output logic        [2:0]              rcp_rd_col_o,
    input  logic        [7:0][  RCP_W-1:0] rcp_rd_data_i,
    output logic                           qcol_rd_en_o,
    output logic                           qcol_rd_table_o,
    output logic        [2:0]              qcol_rd_col_o,
    input  logic        [7:0][    Q_W-1:0] qcol_rd_data_i
);

  localparam int unsigned ROW_SHIFT = 9;
  localparam logic [2:0] LAST = 3'd7;
  // column pass stages less two
  localparam int unsigned READ_AHEAD = 3;

  typedef struct packed {
    logic [2:0]  index;
    jv_xfm_tag_t tag;
  } meta_t;

  localparam int unsigned META_W = $bits(meta_t);

  localparam logic signed [RESID_W-1:0] RESID_MIN = {1'b1, {(RESID_W - 1) {1'b0}}};

  // row count
  logic [2:0] in_row_q;
  jv_xfm_tag_t block_tag_q;
  meta_t row_meta_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_row_q <= '0;
    end else if (in_valid_i) begin
      in_row_q <= in_row_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_row_q == '0) begin
      block_tag_q <= in_tag_i;
    end
  end

  assign row_meta_in = '{index: in_row_q, tag: in_tag_i};

  // row pass
  logic row_valid;
  meta_t row_meta;
  logic [7:0][DCT_R_W-1:0] row_data;

  jv_xfm_row #(
      .IN_W  (RESID_W),
      .OUT_W (DCT_R_W),
      .SHIFT (ROW_SHIFT),
      .META_W(META_W)
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .meta_i (row_meta_in),
      .data_i (in_row_i),
      .valid_o(row_valid),
      .meta_o (row_meta),
      .data_o (row_data)
  );

  // transpose banks
  // two banks suffice, because the eight column reads of a block end by the next block's last row
  logic [7:0][DCT_R_W-1:0] bank_q[2][8];
  logic write_bank_q;
  logic block_done;

  assign block_done = row_valid && row_meta.index == LAST;

  always_ff @(posedge clk_i) begin
    if (row_valid) begin
      bank_q[write_bank_q][row_meta.index] <= row_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_bank_q <= 1'b0;
    end else if (block_done) begin
      write_bank_q <= !write_bank_q;
    end
  end

  // column read
  logic read_active_q;
  logic [2:0] read_column_q;
  jv_xfm_tag_t read_tag_q;
  logic [7:0][DCT_R_W-1:0] column_in;
  meta_t column_meta_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_column_q <= '0;
    end else if (block_done) begin
      read_active_q <= 1'b1;
      read_column_q <= '0;
    end else if (read_active_q) begin
      read_active_q <= read_column_q != LAST;
      read_column_q <= read_column_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_done) begin
      read_tag_q <= row_meta.tag;
    end
  end

  always_comb begin
    for (int y = 0; y < 8; y++) begin
      column_in[y] = bank_q[!write_bank_q][y][read_column_q];
    end
  end

  assign column_meta_in = '{index: read_column_q, tag: read_tag_q};

  // column pass
  logic column_valid;
  meta_t column_meta;
  logic [7:0][DCT_F_W-1:0] column_data;

  jv_xfm_col #(
      .META_W(META_W)
  ) u_column (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(read_active_q),
      .meta_i (column_meta_in),
      .data_i (column_in),
      .valid_o(column_valid),
      .meta_o (column_meta),
      .data_o (column_data)
  );

  // reciprocal read
  // the read goes out two cycles before the column leaves the column pass and its data is
  // registered in between, to keep the input port out of the multiplier path
  typedef struct packed {
    logic       chroma;
    logic [2:0] column;
  } rcp_request_t;

  logic [READ_AHEAD-1:0] rcp_valid_q;
  rcp_request_t rcp_request_q[READ_AHEAD];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcp_valid_q <= '0;
    end else begin
      rcp_valid_q <= {rcp_valid_q[READ_AHEAD-2:0], read_active_q};
    end
  end

  always_ff @(posedge clk_i) begin
    rcp_request_q[0] <= '{chroma: read_tag_q.chroma, column: read_column_q};
    for (int stage = 1; stage < READ_AHEAD; stage++) begin
      rcp_request_q[stage] <= rcp_request_q[stage-1];
    end
  end

  assign rcp_rd_en_o = rcp_valid_q[READ_AHEAD-1];
  assign rcp_rd_table_o = rcp_request_q[READ_AHEAD-1].chroma;
  assign rcp_rd_col_o = rcp_request_q[READ_AHEAD-1].column;

  logic rcp_returned_q;
  logic [7:0][RCP_W-1:0] rcp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcp_returned_q <= 1'b0;
    end else begin
      rcp_returned_q <= rcp_rd_en_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rcp_returned_q) begin
      rcp_q <= rcp_rd_data_i;
    end
  end

  // quantizer
  meta_t out_meta;

  jv_xfm_quant #(
      .META_W(META_W)
  ) u_quant (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(column_valid),
      .meta_i (column_meta),
      .coef_i (column_data),
      .rcp_i  (rcp_q),
      .valid_o(out_valid_o),
      .meta_o (out_meta),
      .q_o    (out_col_o)
  );

  assign out_u_o   = out_meta.index;
  assign out_tag_o = out_meta.tag;

  // quantization entry read
  // entries of an inverse block are read with its column entering the quantizer and are
  // registered in the dequantizer, beside the quantized column
  logic qcol_returned_q;
  logic inverse_valid;

  assign qcol_rd_en_o = column_valid && column_meta.tag.inverse;
  assign qcol_rd_table_o = column_meta.tag.chroma;
  assign qcol_rd_col_o = column_meta.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qcol_returned_q <= 1'b0;
    end else begin
      qcol_returned_q <= qcol_rd_en_o;
    end
  end

  // dequantizer and inverse transform
  assign inverse_valid = out_valid_o && out_meta.tag.inverse;

  jv_xfm_inverse u_inverse (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_valid_i(qcol_returned_q),
      .entry_i      (qcol_rd_data_i),
      .valid_i      (inverse_valid),
      .u_i          (out_meta.index),
      .tag_i        (out_meta.tag),
      .q_i          (out_col_o),
      .inv_valid_o  (inv_valid_o),
      .inv_row_o    (inv_row_o),
      .inv_y_o      (inv_y_o),
      .inv_tag_o    (inv_tag_o)
  );

  // checks
  logic [2:0] write_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_row_q <= '0;
    end else if (row_valid) begin
      write_row_q <= write_row_q + 3'd1;
    end
  end

  `JV_ASSERT(in_tag_stable_a, in_valid_i && in_row_q != '0 |-> in_tag_i == block_tag_q)
  `JV_ASSERT(qcol_ahead_a, inverse_valid == $past(qcol_returned_q))
  `JV_ASSERT(qcol_column_a, out_valid_o && out_tag_o.inverse |-> out_u_o == $past(qcol_rd_col_o, 2))
  `JV_ASSERT(row_order_a, row_valid |-> row_meta.index == write_row_q)
  `JV_ASSERT(bank_free_a, block_done |-> !read_active_q || read_column_q == LAST)
  `JV_ASSERT(rcp_ahead_a, column_valid == $past(rcp_returned_q))
  `JV_ASSERT(rcp_column_a, column_valid |-> column_meta.index == $past(rcp_rd_col_o, 2))
  `JV_ASSERT(out_next_a, out_valid_o && out_u_o != LAST |=> out_valid_o && out_u_o == $past
                         (out_u_o) + 3'd1)
  `JV_ASSERT(out_first_a, !out_valid_o || out_u_o == LAST |=> !out_valid_o || out_u_o == '0)
  `JV_ASSERT(out_tag_a, out_valid_o && out_u_o != LAST |=> out_tag_o == $past(out_tag_o))
  `JV_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `JV_ASSERT_KNOWN(rcp_rd_en_known_a, rcp_rd_en_o)
  `JV_ASSERT_KNOWN(qcol_rd_en_known_a, qcol_rd_en_o)

  for (genvar x = 0; x < 8; x++) begin : g_check
    `JV_ASSERT(in_range_a, in_valid_i |-> in_row_i[x] != RESID_MIN)
  end

endmodule

`include "jv_assert.svh"

module jv_xfm_inverse
  import jv_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          entry_valid_i,
    input  logic        [7:0][   Q_W-1:0] entry_i,
    input  logic                          valid_i,
    input  logic        [2:0]             u_i,
    input  jv_xfm_tag_t                   tag_i,
    input  logic        [7:0][COEF_W-1:0] q_i,
    output logic                          inv_valid_o,
    output logic        [7:0][ INV_W-1:0] inv_row_o,
    output logic        [2:0]             inv_y_o,
    output jv_xfm_tag_t                   inv_tag_o
);

  localparam logic [2:0] LAST = 3'd7;

  typedef struct packed {
    logic [2:0]  index;
    jv_xfm_tag_t tag;
  } meta_t;

  localparam int unsigned META_W = $bits(meta_t);

  // dequantization
  meta_t dequant_meta_in;
  logic dequant_valid;
  meta_t dequant_meta;
  logic [7:0][DEQ_W-1:0] dequant_data;

  assign dequant_meta_in = '{index: u_i, tag: tag_i};

  jv_xfm_dequant #(
      .META_W(META_W)
  ) u_dequant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_valid_i(entry_valid_i),
      .entry_i      (entry_i),
      .valid_i      (valid_i),
      .meta_i       (dequant_meta_in),
      .q_i          (q_i),
      .valid_o      (dequant_valid),
      .meta_o       (dequant_meta),
      .coef_o       (dequant_data)
  );

  // column pass
  logic column_valid;
  meta_t column_meta;
  logic [7:0][INV_H_W-1:0] column_data;

  jv_xfm_idct #(
      .IN_W  (DEQ_W),
      .OUT_W (INV_H_W),
      .SHIFT (INV_FIRST_SHIFT),
      .META_W(META_W)
  ) u_column (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dequant_valid),
      .meta_i (dequant_meta),
      .data_i (dequant_data),
      .valid_o(column_valid),
      .meta_o (column_meta),
      .data_o (column_data)
  );

  // transpose banks, row y of a bank holding H(u, y) for u = 0 to 7
  // a block's rows shift out towards row 0 while the next block loads the other bank
  logic [1:0][7:0][7:0][INV_H_W-1:0] bank_q;
  logic load_bank_q;
  logic column_done;
  logic read_active_q;
  logic read_bank_q;
  logic [2:0] read_row_q;
  jv_xfm_tag_t read_tag_q;

  assign column_done = column_valid && column_meta.index == LAST;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 2; b++) begin
      if (column_valid && load_bank_q == 1'(b)) begin
        for (int y = 0; y < 8; y++) begin
          bank_q[b][y][column_meta.index] <= column_data[y];
        end
      end else if (read_active_q && read_bank_q == 1'(b)) begin
        for (int y = 0; y < 7; y++) begin
          bank_q[b][y] <= bank_q[b][y+1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_bank_q <= 1'b0;
    end else if (column_done) begin
      load_bank_q <= !load_bank_q;
    end
  end

  // row read
  meta_t row_meta_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_bank_q <= 1'b0;
      read_row_q <= '0;
    end else if (column_done) begin
      read_active_q <= 1'b1;
      read_bank_q <= load_bank_q;
      read_row_q <= '0;
    end else if (read_active_q) begin
      read_active_q <= read_row_q != LAST;
      read_row_q <= read_row_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (column_done) begin
      read_tag_q <= column_meta.tag;
    end
  end

  assign row_meta_in = '{index: read_row_q, tag: read_tag_q};

  // row pass
  logic row_valid;
  meta_t row_meta;
  logic [7:0][INV_W-1:0] row_data;

  jv_xfm_idct #(
      .IN_W  (INV_H_W),
      .OUT_W (INV_W),
      .SHIFT (INV_SECOND_SHIFT),
      .META_W(META_W)
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(read_active_q),
      .meta_i (row_meta_in),
      .data_i (bank_q[read_bank_q][0]),
      .valid_o(row_valid),
      .meta_o (row_meta),
      .data_o (row_data)
  );

  // output rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_valid_o <= 1'b0;
    end else begin
      inv_valid_o <= row_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid) begin
      inv_row_o <= row_data;
      inv_y_o   <= row_meta.index;
      inv_tag_o <= row_meta.tag;
    end
  end

  // checks
  logic [2:0] load_column_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_column_q <= '0;
    end else if (column_valid) begin
      load_column_q <= load_column_q + 3'd1;
    end
  end

  `JV_ASSERT(in_next_a, valid_i && u_i != LAST |=> valid_i && u_i == $past(u_i) + 3'd1)
  `JV_ASSERT(in_first_a, !valid_i || u_i == LAST |=> !valid_i || u_i == '0)
  `JV_ASSERT(in_tag_a, valid_i && u_i != LAST |=> tag_i == $past(tag_i))
  `JV_ASSERT(column_order_a, column_valid |-> column_meta.index == load_column_q)
  `JV_ASSERT(bank_free_a, column_done |-> !read_active_q || read_row_q == LAST)
  `JV_ASSERT(bank_apart_a, read_active_q |-> read_bank_q != load_bank_q)
  `JV_ASSERT(row_next_a, inv_valid_o && inv_y_o != LAST |=> inv_valid_o && inv_y_o == $past
                         (inv_y_o) + 3'd1)
  `JV_ASSERT(row_first_a, !inv_valid_o || inv_y_o == LAST |=> !inv_valid_o || inv_y_o == '0)
  `JV_ASSERT(row_tag_a, inv_valid_o && inv_y_o != LAST |=> inv_tag_o == $past(inv_tag_o))
  `JV_ASSERT(row_inverse_a, inv_valid_o |-> inv_tag_o.inverse)
  `JV_ASSERT_KNOWN(inv_valid_known_a, inv_valid_o)

endmodule

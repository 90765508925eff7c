`include "jv_assert.svh"

module jv_regs_qt
  import jv_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             wr_en_i,
    input  logic [  QT_IDX_W-1:0]            wr_index_i,
    input  logic [       Q_W-1:0]            wr_q_i,
    input  logic [     RCP_W-1:0]            wr_rcp_i,
    input  logic                             apb_rd_en_i,
    input  logic [  QT_IDX_W-1:0]            apb_rd_index_i,
    output logic [       Q_W-1:0]            apb_rd_data_o,
    input  logic                             bank_i,
    input  logic                             qt_rd_en_i,
    input  logic                             qt_rd_table_i,
    input  logic [COEF_IDX_W-1:0]            qt_rd_index_i,
    output logic [       Q_W-1:0]            qt_rd_data_o,
    input  logic                             rcp_rd_en_i,
    input  logic                             rcp_rd_table_i,
    input  logic [      UV_W-1:0]            rcp_rd_col_i,
    output logic [           7:0][RCP_W-1:0] rcp_rd_data_o,
    input  logic                             qcol_rd_en_i,
    input  logic                             qcol_rd_table_i,
    input  logic [      UV_W-1:0]            qcol_rd_col_i,
    output logic [           7:0][  Q_W-1:0] qcol_rd_data_o,
    output logic                             min_ok_o,
    output logic [           1:0][  Q_W-1:0] dc_o
);

  localparam int unsigned QT_DEPTH = 2 ** QT_IDX_W;
  localparam int unsigned COL_DEPTH = QT_DEPTH / 8;
  localparam int unsigned COL_AW = $clog2(COL_DEPTH);

  // index fields, k = 8v + u
  logic [  UV_W-1:0] wr_row;
  logic [COL_AW-1:0] wr_column;
  logic [COL_AW-1:0] rcp_rd_column;

  assign wr_row = wr_index_i[COEF_IDX_W-1:UV_W];
  assign wr_column = {wr_index_i[QT_IDX_W-1:COEF_IDX_W], wr_index_i[UV_W-1:0]};
  assign rcp_rd_column = {bank_i, rcp_rd_table_i, rcp_rd_col_i};

  // entries, one copy per read port
  jv_ram_1r1w #(
      .DEPTH(QT_DEPTH),
      .WIDTH(Q_W)
  ) u_q_apb (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_index_i),
      .wr_data_i(wr_q_i),
      .rd_en_i  (apb_rd_en_i),
      .rd_addr_i(apb_rd_index_i),
      .rd_data_o(apb_rd_data_o)
  );

  jv_ram_1r1w #(
      .DEPTH(QT_DEPTH),
      .WIDTH(Q_W)
  ) u_q_pack (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_index_i),
      .wr_data_i(wr_q_i),
      .rd_en_i  (qt_rd_en_i),
      .rd_addr_i({bank_i, qt_rd_table_i, qt_rd_index_i}),
      .rd_data_o(qt_rd_data_o)
  );

  // reciprocals, one array per row v so that a column reads in one cycle
  for (genvar v = 0; v < 8; v++) begin : g_rcp_row
    jv_ram_1r1w #(
        .DEPTH(COL_DEPTH),
        .WIDTH(RCP_W)
    ) u_rcp (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i && wr_row == UV_W'(v)),
        .wr_addr_i(wr_column),
        .wr_data_i(wr_rcp_i),
        .rd_en_i  (rcp_rd_en_i),
        .rd_addr_i(rcp_rd_column),
        .rd_data_o(rcp_rd_data_o[v])
    );
  end

  // entries by column for the dequantizer
  logic [COL_AW-1:0] qcol_rd_column;

  assign qcol_rd_column = {bank_i, qcol_rd_table_i, qcol_rd_col_i};

  for (genvar v = 0; v < 8; v++) begin : g_q_row
    jv_ram_1r1w #(
        .DEPTH(COL_DEPTH),
        .WIDTH(Q_W)
    ) u_q_column (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i && wr_row == UV_W'(v)),
        .wr_addr_i(wr_column),
        .wr_data_i(wr_q_i),
        .rd_en_i  (qcol_rd_en_i),
        .rd_addr_i(qcol_rd_column),
        .rd_data_o(qcol_rd_data_o[v])
    );
  end

  // entries below the link-mode minimum, per bank
  localparam int unsigned BANK_ENTRIES = QT_DEPTH / 2;

  logic [1:0][BANK_ENTRIES-1:0] low_q;
  logic min_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '1;
      min_ok_q <= 1'b0;
    end else begin
      if (wr_en_i) begin
        low_q[wr_index_i[QT_IDX_W-1]][wr_index_i[QT_IDX_W-2:0]] <= wr_q_i < Q_W'(LINK_QT_MIN);
      end
      min_ok_q <= low_q[bank_i] == '0;
    end
  end

  assign min_ok_o = min_ok_q;

  // dc entries of both tables of each bank, for the link-mode fallback
  logic [1:0][1:0][Q_W-1:0] dc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= {4{Q_W'(1)}};
    end else if (wr_en_i && wr_index_i[COEF_IDX_W-1:0] == '0) begin
      dc_q[wr_index_i[QT_IDX_W-1]][wr_index_i[COEF_IDX_W]] <= wr_q_i;
    end
  end

  assign dc_o = dc_q[bank_i];

  // checks
  `JV_ASSERT_KNOWN(wr_en_known_a, wr_en_i)
  `JV_ASSERT(wr_q_nonzero_a, wr_en_i |-> wr_q_i != '0)

endmodule

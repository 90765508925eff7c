module jv_huff_unit_tb
  import jv_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  sweep_valid_i,
    input  logic [           7:0] sweep_index_i,
    input  logic                  hist_valid_i,
    output logic                  hist_ready_o,
    input  logic [     TBL_W-1:0] hist_table_i,
    input  logic [     SYM_W-1:0] hist_symbol_i,
    input  logic                  swap_i,
    input  logic                  tb_rd_valid_i,
    output logic                  rd_ready_o,
    input  logic [     TBL_W-1:0] tb_rd_table_i,
    input  logic [     SYM_W-1:0] tb_rd_symbol_i,
    input  logic                  tb_rd_clear_i,
    output logic                  rd_count_valid_o,
    output logic [HIST_CNT_W-1:0] rd_count_o,
    output logic                  build_rd_valid_o,
    output logic [     TBL_W-1:0] build_rd_table_o,
    input  logic                  start_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic                  code_wr_valid_o,
    output logic [     TBL_W-1:0] code_wr_table_o,
    output logic [     SYM_W-1:0] code_wr_symbol_o,
    output logic [    CODE_W-1:0] code_wr_code_o,
    output logic [    CLEN_W-1:0] code_wr_len_o,
    output logic                  dht_wr_valid_o,
    output logic [     TBL_W-1:0] dht_wr_table_o,
    output logic [           7:0] dht_wr_index_o,
    output logic [           7:0] dht_wr_data_o
);

  // the testbench reads the held bank through the builder's port while the builder is idle
  logic rd_valid;
  jv_table_e rd_table;
  logic [SYM_W-1:0] rd_symbol;
  logic rd_clear;
  logic build_rd_valid;
  jv_table_e build_rd_table;
  logic [SYM_W-1:0] build_rd_symbol;
  logic build_rd_clear;
  jv_table_e code_wr_table;
  jv_table_e dht_wr_table;

  assign rd_valid = busy_o ? build_rd_valid : tb_rd_valid_i;
  assign rd_table = busy_o ? build_rd_table : jv_table_e'(tb_rd_table_i);
  assign rd_symbol = busy_o ? build_rd_symbol : tb_rd_symbol_i;
  assign rd_clear = busy_o ? build_rd_clear : tb_rd_clear_i;
  assign build_rd_valid_o = build_rd_valid && rd_ready_o;
  assign build_rd_table_o = build_rd_table;
  assign code_wr_table_o = code_wr_table;
  assign dht_wr_table_o = dht_wr_table;

  jv_huff_hist u_hist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_valid_i   (sweep_valid_i),
      .sweep_index_i   (sweep_index_i),
      .hist_valid_i    (hist_valid_i),
      .hist_ready_o    (hist_ready_o),
      .hist_table_i    (jv_table_e'(hist_table_i)),
      .hist_symbol_i   (hist_symbol_i),
      .swap_i          (swap_i),
      .rd_valid_i      (rd_valid),
      .rd_ready_o      (rd_ready_o),
      .rd_table_i      (rd_table),
      .rd_symbol_i     (rd_symbol),
      .rd_clear_i      (rd_clear),
      .rd_count_valid_o(rd_count_valid_o),
      .rd_count_o      (rd_count_o)
  );

  jv_huff_build u_build (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .start_i              (start_i),
      .busy_o               (busy_o),
      .done_o               (done_o),
      .hist_rd_valid_o      (build_rd_valid),
      .hist_rd_ready_i      (rd_ready_o),
      .hist_rd_table_o      (build_rd_table),
      .hist_rd_symbol_o     (build_rd_symbol),
      .hist_rd_clear_o      (build_rd_clear),
      .hist_rd_count_valid_i(rd_count_valid_o && busy_o),
      .hist_rd_count_i      (rd_count_o),
      .code_wr_valid_o      (code_wr_valid_o),
      .code_wr_table_o      (code_wr_table),
      .code_wr_symbol_o     (code_wr_symbol_o),
      .code_wr_code_o       (code_wr_code_o),
      .code_wr_len_o        (code_wr_len_o),
      .dht_wr_valid_o       (dht_wr_valid_o),
      .dht_wr_table_o       (dht_wr_table),
      .dht_wr_index_o       (dht_wr_index_o),
      .dht_wr_data_o        (dht_wr_data_o)
  );

endmodule

`include "jv_assert.svh"

module jv_huff
  import jv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // histogram clear after reset
    input logic       sweep_valid_i,
    input logic [7:0] sweep_index_i,

    // frame
    /* verilator lint_off UNUSEDSIGNAL */
    // only the adaptation flag is needed here
    input jv_desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     frame_begin_i,

    // histogram events
    input  logic                  hist_valid_i,
    output logic                  hist_ready_o,
    input  jv_table_e             hist_table_i,
    input  logic      [SYM_W-1:0] hist_symbol_i,
    input  logic                  hist_frame_end_i,

    input  logic parity_err_i,
    output logic build_busy_o,

    // set of a slice that starts now
    output logic new_dflt_o,

    // code look-up
    input  logic                   lk_valid_i,
    input  logic                   lk_dflt_i,
    input  jv_table_e              lk_table_i,
    input  logic      [ SYM_W-1:0] lk_symbol_i,
    output logic      [CODE_W-1:0] lk_code_o,
    output logic      [CLEN_W-1:0] lk_len_o,
    output logic                   lk_perr_o,

    // length lanes
    input  logic      [LEN_LANES-1:0]             len_rd_valid_i,
    input  logic      [LEN_LANES-1:0]             len_rd_dflt_i,
    input  jv_table_e [LEN_LANES-1:0]             len_rd_table_i,
    input  logic      [LEN_LANES-1:0][ SYM_W-1:0] len_rd_symbol_i,
    output logic      [LEN_LANES-1:0][CLEN_W-1:0] len_rd_len_o,

    // DHT contents
    input  logic            dht_rd_en_i,
    input  logic [1:0]      dht_rd_table_i,
    input  logic [7:0]      dht_rd_index_i,
    output logic [7:0]      dht_rd_data_o,
    output logic [3:0][7:0] dht_count_o,

    // status
    output jv_set_e                cur_set_o,
    output logic    [SET_ID_W-1:0] set_id_o,
    output logic                   set_changed_o,
    output logic                   set_pending_o,
    output logic                   build_cycles_valid_o,
    output logic    [   CNT_W-1:0] build_cycles_o,
    output logic                   ev_build_done_o
);

  // set control
  jv_set_e cur_set_q;
  logic pending_q;
  logic pending_half_q;
  logic perr_seen_q;
  logic last_half_q;
  logic busy_q;
  logic build_half_q;
  logic [CNT_W-1:0] cycles_q;
  logic build_start;
  logic build_half;
  logic build_done;
  logic build_running;

  assign build_start = hist_frame_end_i && desc_i.adapt_en;

  always_comb begin
    case (cur_set_q)
      SET_HALF0: build_half = 1'b1;
      SET_HALF1: build_half = 1'b0;
      default:   build_half = !last_half_q;
    endcase
  end

  // a parity error returns to the default set, for new slices at once and for every look-up at the
  // next frame start, because the open frame keeps reading the half it started with
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_set_q      <= SET_DEFAULT;
      pending_q      <= 1'b0;
      pending_half_q <= 1'b0;
      perr_seen_q    <= 1'b0;
    end else begin
      if (frame_begin_i) begin
        perr_seen_q <= 1'b0;
        if (perr_seen_q || parity_err_i) begin
          cur_set_q <= SET_DEFAULT;
          pending_q <= 1'b0;
        end else if (desc_i.adapt_en && pending_q) begin
          cur_set_q <= pending_half_q ? SET_HALF1 : SET_HALF0;
          pending_q <= 1'b0;
        end
      end else begin
        if (parity_err_i) begin
          perr_seen_q <= 1'b1;
        end
        if (build_done) begin
          pending_q      <= 1'b1;
          pending_half_q <= build_half_q;
        end
      end
    end
  end

  // set identifiers, 0 for the default set and 1 to 255 for built sets in turn
  logic [SET_ID_W-1:0] set_id_q;
  logic [SET_ID_W-1:0] last_id_q;
  logic [SET_ID_W-1:0] next_id;
  logic set_changed_q;
  logic to_default;
  logic to_built;

  assign to_default = frame_begin_i && (perr_seen_q || parity_err_i);
  assign to_built = frame_begin_i && !to_default && desc_i.adapt_en && pending_q;
  assign next_id = &last_id_q ? SET_ID_W'(1) : last_id_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_id_q <= '0;
      last_id_q <= '0;
      set_changed_q <= 1'b0;
    end else begin
      set_changed_q <= (to_default && cur_set_q != SET_DEFAULT) || to_built;
      if (to_default) begin
        set_id_q <= '0;
      end else if (to_built) begin
        set_id_q  <= next_id;
        last_id_q <= next_id;
      end
    end
  end

  assign set_id_o = set_id_q;
  assign set_changed_o = set_changed_q;
  assign new_dflt_o = cur_set_q == SET_DEFAULT || perr_seen_q;

  // build control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      build_half_q <= 1'b0;
      last_half_q  <= 1'b1;
      cycles_q     <= '0;
    end else if (build_start && !busy_q) begin
      busy_q       <= 1'b1;
      build_half_q <= build_half;
      last_half_q  <= build_half;
      cycles_q     <= CNT_W'(1);
    end else if (busy_q) begin
      if (build_done) begin
        busy_q <= 1'b0;
      end
      if (cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  assign build_busy_o = busy_q;
  assign cur_set_o = cur_set_q;
  assign set_pending_o = pending_q;
  assign build_cycles_valid_o = build_done;
  assign build_cycles_o = cycles_q;
  assign ev_build_done_o = build_done;

  // histograms and builder
  logic hist_rd_valid;
  logic hist_rd_ready;
  jv_table_e hist_rd_table;
  logic [SYM_W-1:0] hist_rd_symbol;
  logic hist_rd_clear;
  logic hist_rd_count_valid;
  logic [HIST_CNT_W-1:0] hist_rd_count;
  logic code_wr_valid;
  jv_table_e code_wr_table;
  logic [SYM_W-1:0] code_wr_symbol;
  logic [CODE_W-1:0] code_wr_code;
  logic [CLEN_W-1:0] code_wr_len;
  logic dht_wr_valid;
  jv_table_e dht_wr_table;
  logic [7:0] dht_wr_index;
  logic [7:0] dht_wr_data;

  // only frames with adaptation are counted, so a build sees exactly the frame before it
  logic count_valid;

  assign count_valid = hist_valid_i && desc_i.adapt_en;

  jv_huff_hist u_hist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_valid_i   (sweep_valid_i),
      .sweep_index_i   (sweep_index_i),
      .hist_valid_i    (count_valid),
      .hist_ready_o    (hist_ready_o),
      .hist_table_i    (hist_table_i),
      .hist_symbol_i   (hist_symbol_i),
      .swap_i          (build_start),
      .rd_valid_i      (hist_rd_valid),
      .rd_ready_o      (hist_rd_ready),
      .rd_table_i      (hist_rd_table),
      .rd_symbol_i     (hist_rd_symbol),
      .rd_clear_i      (hist_rd_clear),
      .rd_count_valid_o(hist_rd_count_valid),
      .rd_count_o      (hist_rd_count)
  );

  jv_huff_build u_build (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .start_i              (build_start),
      .busy_o               (build_running),
      .done_o               (build_done),
      .hist_rd_valid_o      (hist_rd_valid),
      .hist_rd_ready_i      (hist_rd_ready),
      .hist_rd_table_o      (hist_rd_table),
      .hist_rd_symbol_o     (hist_rd_symbol),
      .hist_rd_clear_o      (hist_rd_clear),
      .hist_rd_count_valid_i(hist_rd_count_valid),
      .hist_rd_count_i      (hist_rd_count),
      .code_wr_valid_o      (code_wr_valid),
      .code_wr_table_o      (code_wr_table),
      .code_wr_symbol_o     (code_wr_symbol),
      .code_wr_code_o       (code_wr_code),
      .code_wr_len_o        (code_wr_len),
      .dht_wr_valid_o       (dht_wr_valid),
      .dht_wr_table_o       (dht_wr_table),
      .dht_wr_index_o       (dht_wr_index),
      .dht_wr_data_o        (dht_wr_data)
  );

  // result writes into the back half
  logic [CODE_INDEX_W-1:0] wr_index;
  logic wr_hit;
  logic code_wr;

  jv_huff_index u_wr_index (
      .table_i (code_wr_table),
      .symbol_i(code_wr_symbol),
      .index_o (wr_index),
      .valid_o (wr_hit)
  );

  assign code_wr = code_wr_valid && wr_hit;

  // default set
  logic [CODE_INDEX_W-1:0] rom_index;
  logic [CODE_W-1:0] rom_code;
  logic [CLEN_W-1:0] rom_len;
  logic [LEN_LANES-1:0][CODE_INDEX_W-1:0] rom_lane_index;
  logic [LEN_LANES-1:0][CLEN_W-1:0] rom_lane_len;
  logic [DHT_ADDR_W-1:0] rom_dht_index;
  logic [7:0] rom_dht_data;

  jv_huff_rom u_rom (
      .index_i     (rom_index),
      .code_o      (rom_code),
      .len_o       (rom_len),
      .lane_index_i(rom_lane_index),
      .lane_len_o  (rom_lane_len),
      .dht_index_i (rom_dht_index),
      .dht_data_o  (rom_dht_data)
  );

  jv_huff_tbl u_code (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cur_set_i  (cur_set_q),
      .lk_valid_i (lk_valid_i),
      .lk_dflt_i  (lk_dflt_i),
      .lk_table_i (lk_table_i),
      .lk_symbol_i(lk_symbol_i),
      .lk_code_o  (lk_code_o),
      .lk_len_o   (lk_len_o),
      .lk_perr_o  (lk_perr_o),
      .rom_index_o(rom_index),
      .rom_code_i (rom_code),
      .rom_len_i  (rom_len),
      .wr_valid_i (code_wr),
      .wr_half_i  (build_half_q),
      .wr_index_i (wr_index),
      .wr_code_i  (code_wr_code),
      .wr_len_i   (code_wr_len)
  );

  jv_huff_len u_len (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cur_set_i  (cur_set_q),
      .rd_valid_i (len_rd_valid_i),
      .rd_dflt_i  (len_rd_dflt_i),
      .rd_table_i (len_rd_table_i),
      .rd_symbol_i(len_rd_symbol_i),
      .rd_len_o   (len_rd_len_o),
      .rom_index_o(rom_lane_index),
      .rom_len_i  (rom_lane_len),
      .wr_valid_i (code_wr),
      .wr_half_i  (build_half_q),
      .wr_index_i (wr_index),
      .wr_len_i   (code_wr_len)
  );

  jv_huff_dht u_dht (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cur_set_i   (cur_set_q),
      .rd_en_i     (dht_rd_en_i),
      .rd_table_i  (dht_rd_table_i),
      .rd_index_i  (dht_rd_index_i),
      .rd_data_o   (dht_rd_data_o),
      .count_o     (dht_count_o),
      .rom_index_o (rom_dht_index),
      .rom_data_i  (rom_dht_data),
      .start_i     (build_start && !busy_q),
      .start_half_i(build_half),
      .wr_valid_i  (dht_wr_valid),
      .wr_half_i   (build_half_q),
      .wr_table_i  (dht_wr_table),
      .wr_index_i  (dht_wr_index),
      .wr_data_i   (dht_wr_data)
  );

  // checks
  `JV_ASSERT(start_idle_a, !build_start || !busy_q)
  `JV_ASSERT(start_no_pending_a, !build_start || !pending_q)
  `JV_ASSERT(running_a, !build_running || busy_q)
  `JV_ASSERT(done_busy_a, !build_done || busy_q)
  `JV_ASSERT(code_symbol_a, !code_wr_valid || wr_hit)
  `JV_ASSERT(write_busy_a, !(code_wr_valid || dht_wr_valid) || busy_q)
  `JV_ASSERT(begin_idle_a, !frame_begin_i || !busy_q)
  `JV_ASSERT(set_id_default_a, (set_id_q == '0) == (cur_set_q == SET_DEFAULT))

endmodule

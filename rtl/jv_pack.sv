`include "jv_assert.svh"

module jv_pack
  import jv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // frame
    /* verilator lint_off UNUSEDSIGNAL */
    // only the chroma format, frame geometry and frame number are needed here
    input jv_desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     frame_begin_i,
    input logic     verdict_valid_i,
    input logic     verdict_reject_i,

    // symbols
    input  logic    sym_valid_i,
    output logic    sym_ready_o,
    input  jv_sym_t sym_i,

    // code look-up
    output logic                   lk_valid_o,
    output jv_table_e              lk_table_o,
    output logic      [ SYM_W-1:0] lk_symbol_o,
    input  logic      [CODE_W-1:0] lk_code_i,
    input  logic      [CLEN_W-1:0] lk_len_i,
    input  logic                   lk_perr_i,

    // DHT contents
    output logic            dht_rd_en_o,
    output logic [1:0]      dht_rd_table_o,
    output logic [7:0]      dht_rd_index_o,
    input  logic [7:0]      dht_rd_data_i,
    input  logic [3:0][7:0] dht_count_i,

    // quantization entries
    output logic           qt_rd_en_o,
    output logic           qt_rd_table_o,
    output logic [    5:0] qt_rd_index_o,
    input  logic [Q_W-1:0] qt_rd_data_i,

    // bitstream
    output logic             bs_tvalid_o,
    input  logic             bs_tready_i,
    output logic [BS_DW-1:0] bs_tdata_o,
    output logic [BS_KW-1:0] bs_tkeep_o,
    output logic             bs_tlast_o,
    output logic [BS_UW-1:0] bs_tuser_o,

    // status
    output logic                hdr_done_o,
    output logic                frame_done_o,
    output logic                abort_o,
    output logic                ev_parity_o,
    output logic                pk_mcu_done_o,
    output logic [BUDGET_W-1:0] pk_data_bits_o,
    output logic                slice_bytes_valid_o,
    output logic [   CNT_W-1:0] slice_bytes_o,
    output logic                ev_frame_done_o
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned FIFO_DEPTH = 16;
  // cycles from symbol acceptance to the output queue, one word each at most
  localparam int unsigned IN_FLIGHT = 7;

  logic room;
  logic out_idle;
  logic hdr_start;
  logic hdr_busy;
  logic hdr_issued;
  logic hdr_issued_q;
  logic hdr_left;
  logic hdr_done_q;
  logic eoi_left;
  logic eoi_seen_q;
  logic done_sent_q;
  logic frame_done_q;
  logic ev_frame_done_q;
  logic frame_over;
  logic bits_busy;
  logic aborted;
  logic term_seen;

  // header
  logic hdr_valid;
  logic [7:0] hdr_byte;
  logic hdr_last;
  jv_tuser_t hdr_tuser;

  // slice data
  logic bits_valid;
  logic [BS_KW-1:0][7:0] bits_data;
  logic [COUNT_W-1:0] bits_count;
  logic bits_last;
  logic bits_eoi;
  jv_tuser_t bits_tuser;

  // output groups
  logic grp_valid;
  logic [BS_KW-1:0][7:0] grp_data;
  logic [COUNT_W-1:0] grp_count;
  logic grp_last;
  logic grp_eoi;
  jv_tuser_t grp_tuser;

  assign hdr_start = verdict_valid_i && !verdict_reject_i;

  jv_pack_hdr u_hdr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (hdr_start),
      .room_i        (room),
      .chroma_i      (desc_i.chroma),
      .width_i       (desc_i.width),
      .height_i      (desc_i.height),
      .mcu_cols_i    (desc_i.mcu_cols),
      .frame_num_i   (desc_i.frame_num),
      .busy_o        (hdr_busy),
      .done_o        (hdr_issued),
      .qt_rd_en_o    (qt_rd_en_o),
      .qt_rd_table_o (qt_rd_table_o),
      .qt_rd_index_o (qt_rd_index_o),
      .qt_rd_data_i  (qt_rd_data_i),
      .dht_rd_en_o   (dht_rd_en_o),
      .dht_rd_table_o(dht_rd_table_o),
      .dht_rd_index_o(dht_rd_index_o),
      .dht_rd_data_i (dht_rd_data_i),
      .dht_count_i   (dht_count_i),
      .grp_valid_o   (hdr_valid),
      .grp_byte_o    (hdr_byte),
      .grp_last_o    (hdr_last),
      .grp_tuser_o   (hdr_tuser)
  );

  jv_pack_bits u_bits (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_begin_i (frame_begin_i),
      .frame_num_i   (desc_i.frame_num),
      .open_i        (hdr_issued_q),
      .room_i        (room),
      .sym_valid_i   (sym_valid_i),
      .sym_ready_o   (sym_ready_o),
      .sym_i         (sym_i),
      .lk_valid_o    (lk_valid_o),
      .lk_table_o    (lk_table_o),
      .lk_symbol_o   (lk_symbol_o),
      .lk_code_i     (lk_code_i),
      .lk_len_i      (lk_len_i),
      .lk_perr_i     (lk_perr_i),
      .grp_valid_o   (bits_valid),
      .grp_data_o    (bits_data),
      .grp_count_o   (bits_count),
      .grp_last_o    (bits_last),
      .grp_eoi_o     (bits_eoi),
      .grp_tuser_o   (bits_tuser),
      .busy_o        (bits_busy),
      .abort_o       (abort_o),
      .aborted_o     (aborted),
      .term_seen_o   (term_seen),
      .pk_mcu_done_o (pk_mcu_done_o),
      .pk_data_bits_o(pk_data_bits_o)
  );

  // the header is fully issued before the first symbol is taken, so the sources never meet
  always_comb begin
    grp_valid = hdr_valid || bits_valid;
    if (hdr_valid) begin
      grp_data  = {56'b0, hdr_byte};
      grp_count = COUNT_W'(1);
      grp_last  = hdr_last;
      grp_eoi   = 1'b0;
      grp_tuser = hdr_tuser;
    end else begin
      grp_data  = bits_data;
      grp_count = bits_count;
      grp_last  = bits_last;
      grp_eoi   = bits_eoi;
      grp_tuser = bits_tuser;
    end
  end

  jv_pack_out #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .ROOM      (IN_FLIGHT)
  ) u_out (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .grp_valid_i        (grp_valid),
      .grp_data_i         (grp_data),
      .grp_count_i        (grp_count),
      .grp_last_i         (grp_last),
      .grp_eoi_i          (grp_eoi),
      .grp_tuser_i        (grp_tuser),
      .room_o             (room),
      .idle_o             (out_idle),
      .bs_tvalid_o        (bs_tvalid_o),
      .bs_tready_i        (bs_tready_i),
      .bs_tdata_o         (bs_tdata_o),
      .bs_tkeep_o         (bs_tkeep_o),
      .bs_tlast_o         (bs_tlast_o),
      .bs_tuser_o         (bs_tuser_o),
      .hdr_left_o         (hdr_left),
      .eoi_left_o         (eoi_left),
      .slice_bytes_valid_o(slice_bytes_valid_o),
      .slice_bytes_o      (slice_bytes_o)
  );

  // frame progress
  assign frame_over = (eoi_seen_q || eoi_left) && !done_sent_q && (!aborted || term_seen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_issued_q    <= 1'b0;
      hdr_done_q      <= 1'b0;
      eoi_seen_q      <= 1'b0;
      done_sent_q     <= 1'b0;
      frame_done_q    <= 1'b0;
      ev_frame_done_q <= 1'b0;
    end else begin
      frame_done_q    <= frame_over;
      ev_frame_done_q <= frame_over && !aborted;
      if (frame_begin_i) begin
        hdr_issued_q <= 1'b0;
        hdr_done_q   <= 1'b0;
        eoi_seen_q   <= 1'b0;
        done_sent_q  <= 1'b0;
      end else begin
        if (hdr_issued) begin
          hdr_issued_q <= 1'b1;
        end
        if (hdr_left) begin
          hdr_done_q <= 1'b1;
        end
        if (eoi_left) begin
          eoi_seen_q <= 1'b1;
        end
        if (frame_over) begin
          done_sent_q <= 1'b1;
        end
      end
    end
  end

  assign hdr_done_o = hdr_done_q;
  assign frame_done_o = frame_done_q;
  assign ev_frame_done_o = ev_frame_done_q;
  assign ev_parity_o = abort_o;

  // checks
  `JV_ASSERT_NEVER(sources_meet_a, hdr_valid && bits_valid)
  `JV_ASSERT(header_alone_a, !hdr_busy || !bits_busy)
  `JV_ASSERT(begin_quiet_a, !frame_begin_i || (out_idle && !bits_busy && !hdr_busy))
  `JV_ASSERT(verdict_once_a, !(hdr_start && (hdr_busy || hdr_issued_q)))
  `JV_ASSERT(frame_done_once_a, !(frame_done_q && frame_over))

endmodule

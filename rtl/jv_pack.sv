`include "jv_assert.svh"

module jv_pack
  import jv_pkg::*;
  import jv_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // frame
    /* verilator lint_off UNUSEDSIGNAL */
    // only the mode, chroma format, frame geometry and frame number are needed here
    input jv_desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     frame_begin_i,
    input logic     verdict_valid_i,
    input logic     verdict_reject_i,

    // table set of the frame
    input logic [SET_ID_W-1:0] set_id_i,
    input logic                set_changed_i,
    input logic                resend_i,

    // left map of the link frame, from the cycle after its verdict
    input logic [MAX_MB_COLS-1:0] left_map_i,

    // symbols, with the MB row and the table set of their slice
    input  logic                sym_valid_i,
    output logic                sym_ready_o,
    input  jv_sym_t             sym_i,
    input  logic    [MCU_W-1:0] sym_row_i,
    input  logic                sym_dflt_i,

    // code look-up
    output logic                   lk_valid_o,
    output logic                   lk_dflt_o,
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
    output logic                    hdr_done_o,
    output logic                    frame_done_o,
    output logic                    abort_o,
    output logic                    ev_parity_o,
    output jv_rows_t                lost_o,
    output logic                    pk_mcu_done_o,
    output logic     [BUDGET_W-1:0] pk_data_bits_o,
    output logic                    slice_bytes_valid_o,
    output logic     [   CNT_W-1:0] slice_bytes_o,
    output logic                    ev_frame_done_o
);

  localparam int unsigned FIFO_DEPTH = 16;
  // cycles from symbol acceptance to the output queue, one word each at most
  localparam int unsigned IN_FLIGHT = 7;
  localparam int unsigned IN_FLIGHT_LINK = IN_FLIGHT + 1;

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
  logic link;
  logic carried_q;
  logic slice_perr;
  logic slice_lost;

  // header
  logic jpeg_start;
  logic jpeg_busy;
  logic jpeg_issued;
  logic jpeg_valid;
  logic [7:0] jpeg_byte;
  logic jpeg_last;
  jv_tuser_t jpeg_tuser;
  logic jpeg_qt_en;
  logic jpeg_qt_table;
  logic [5:0] jpeg_qt_index;
  logic link_start;
  logic link_busy;
  logic link_issued;
  logic link_valid;
  logic [7:0] link_byte;
  logic link_last;
  logic link_perr;
  jv_tuser_t link_tuser;
  logic link_qt_en;
  logic link_qt_table;
  logic [5:0] link_qt_index;
  logic link_lk_valid;
  jv_table_e link_lk_table;
  logic [SYM_W-1:0] link_lk_symbol;
  logic hdr_valid;
  logic [7:0] hdr_byte;
  logic hdr_last;
  jv_tuser_t hdr_tuser;

  // symbol look-ups of the slice data
  logic bits_lk_valid;
  jv_table_e bits_lk_table;
  logic [SYM_W-1:0] bits_lk_symbol;

  // slice data
  logic bits_valid;
  jv_group_t bits_group;

  // output groups, before and after the link framing
  logic grp_valid;
  jv_group_t grp;
  logic out_valid;
  jv_group_t out;
  logic slice_open;
  logic slice_opened;
  logic link_idle;

  assign link = desc_i.mode == MODE_LINK;
  assign hdr_start = verdict_valid_i && !verdict_reject_i;
  assign jpeg_start = hdr_start && !link;
  assign link_start = hdr_start && link;

  jv_pack_hdr u_hdr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (jpeg_start),
      .room_i        (room),
      .chroma_i      (desc_i.chroma),
      .width_i       (desc_i.width),
      .height_i      (desc_i.height),
      .mcu_cols_i    (desc_i.mcu_cols),
      .frame_num_i   (desc_i.frame_num),
      .busy_o        (jpeg_busy),
      .done_o        (jpeg_issued),
      .qt_rd_en_o    (jpeg_qt_en),
      .qt_rd_table_o (jpeg_qt_table),
      .qt_rd_index_o (jpeg_qt_index),
      .qt_rd_data_i  (qt_rd_data_i),
      .dht_rd_en_o   (dht_rd_en_o),
      .dht_rd_table_o(dht_rd_table_o),
      .dht_rd_index_o(dht_rd_index_o),
      .dht_rd_data_i (dht_rd_data_i),
      .dht_count_i   (dht_count_i),
      .grp_valid_o   (jpeg_valid),
      .grp_byte_o    (jpeg_byte),
      .grp_last_o    (jpeg_last),
      .grp_tuser_o   (jpeg_tuser)
  );

  // a link frame header carries the code lengths once per table set, and again on a resend
  logic carry;

  assign carry = !carried_q || set_changed_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carried_q <= 1'b0;
    end else if (link_start) begin
      carried_q <= 1'b1;
    end else if (set_changed_i) begin
      carried_q <= 1'b0;
    end
  end

  jv_pack_link_hdr u_link_hdr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (link_start),
      .room_i       (room),
      .width_i      (desc_i.width),
      .height_i     (desc_i.height),
      .rows_i       (desc_i.rows_per_slice),
      .cols_i       (desc_i.mcu_cols),
      .frame_num_i  (desc_i.frame_num),
      .set_id_i     (set_id_i),
      .carry_i      (carry),
      .resend_i     (resend_i),
      .left_map_i   (left_map_i),
      .busy_o       (link_busy),
      .done_o       (link_issued),
      .qt_rd_en_o   (link_qt_en),
      .qt_rd_table_o(link_qt_table),
      .qt_rd_index_o(link_qt_index),
      .qt_rd_data_i (qt_rd_data_i),
      .lk_valid_o   (link_lk_valid),
      .lk_table_o   (link_lk_table),
      .lk_symbol_o  (link_lk_symbol),
      .lk_len_i     (lk_len_i),
      .lk_perr_i    (lk_perr_i),
      .grp_valid_o  (link_valid),
      .grp_byte_o   (link_byte),
      .grp_last_o   (link_last),
      .grp_perr_o   (link_perr),
      .grp_tuser_o  (link_tuser)
  );

  // one header writer runs at a time, selected by the frame's mode
  assign hdr_busy = jpeg_busy || link_busy;
  assign hdr_issued = jpeg_issued || link_issued;
  assign hdr_valid = jpeg_valid || link_valid;
  assign hdr_byte = link ? link_byte : jpeg_byte;
  assign hdr_last = link ? link_last : jpeg_last;
  assign hdr_tuser = link ? link_tuser : jpeg_tuser;
  assign qt_rd_en_o = jpeg_qt_en || link_qt_en;
  assign qt_rd_table_o = link ? link_qt_table : jpeg_qt_table;
  assign qt_rd_index_o = link ? link_qt_index : jpeg_qt_index;

  // the link header's reads end before the first symbol is taken
  assign lk_valid_o = link_busy ? link_lk_valid : bits_lk_valid;
  assign lk_dflt_o = !link_busy && link && sym_dflt_i;
  assign lk_table_o = link_busy ? link_lk_table : bits_lk_table;
  assign lk_symbol_o = link_busy ? link_lk_symbol : bits_lk_symbol;

  jv_pack_bits u_bits (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_begin_i (frame_begin_i),
      .frame_num_i   (desc_i.frame_num),
      .open_i        (hdr_issued_q),
      .room_i        (room),
      .link_i        (link),
      .slice_open_i  (slice_open),
      .slice_opened_i(slice_opened),
      .abort_i       (link_perr),
      .sym_valid_i   (sym_valid_i),
      .sym_ready_o   (sym_ready_o),
      .sym_i         (sym_i),
      .lk_valid_o    (bits_lk_valid),
      .lk_table_o    (bits_lk_table),
      .lk_symbol_o   (bits_lk_symbol),
      .lk_code_i     (lk_code_i),
      .lk_len_i      (lk_len_i),
      .lk_perr_i     (lk_perr_i),
      .grp_valid_o   (bits_valid),
      .grp_data_o    (bits_group.data),
      .grp_count_o   (bits_group.count),
      .grp_last_o    (bits_group.last),
      .grp_eoi_o     (bits_group.eoi),
      .grp_tuser_o   (bits_group.tuser),
      .busy_o        (bits_busy),
      .abort_o       (abort_o),
      .aborted_o     (aborted),
      .term_seen_o   (term_seen),
      .slice_perr_o  (slice_perr),
      .slice_lost_o  (slice_lost),
      .pk_mcu_done_o (pk_mcu_done_o),
      .pk_data_bits_o(pk_data_bits_o)
  );

  // the header is fully issued before the first symbol is taken, so the sources never meet
  always_comb begin
    grp_valid = hdr_valid || bits_valid;
    grp = bits_group;
    if (hdr_valid) begin
      grp.data  = {56'b0, hdr_byte};
      grp.count = GROUP_COUNT_W'(1);
      grp.last  = hdr_last;
      grp.eoi   = 1'b0;
      grp.tuser = hdr_tuser;
    end
  end

  jv_pack_link u_link (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_i       (link),
      .frame_begin_i(frame_begin_i),
      .frame_num_i  (desc_i.frame_num),
      .set_id_i     (set_id_i),
      .room_i       (room),
      .sym_valid_i  (sym_valid_i),
      .sym_dflt_i   (sym_dflt_i),
      .grp_valid_i  (grp_valid),
      .grp_i        (grp),
      .grp_perr_i   (link_perr),
      .grp_valid_o  (out_valid),
      .grp_o        (out),
      .open_o       (slice_open),
      .opened_o     (slice_opened),
      .idle_o       (link_idle)
  );

  jv_pack_out #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .ROOM      (IN_FLIGHT),
      .ROOM_LINK (IN_FLIGHT_LINK)
  ) u_out (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .link_i             (link),
      .grp_valid_i        (out_valid),
      .grp_data_i         (out.data),
      .grp_count_i        (out.count),
      .grp_last_i         (out.last),
      .grp_eoi_i          (out.eoi),
      .grp_tuser_i        (out.tuser),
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
  assign ev_parity_o = abort_o || slice_perr;

  // rows of a link slice whose data a parity error ended, from its first and its last symbol
  logic [MCU_W-1:0] first_row_q;
  logic [MCU_W-1:0] last_row_q;
  jv_rows_t lost_q;

  always_ff @(posedge clk_i) begin
    if (slice_opened) begin
      first_row_q <= sym_row_i;
    end
    if (sym_valid_i && sym_ready_o) begin
      last_row_q <= sym_row_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      lost_q.valid <= slice_lost;
      if (slice_lost) begin
        lost_q.first <= first_row_q;
        lost_q.last  <= last_row_q;
      end
    end
  end

  assign lost_o = lost_q;

  // checks
  `JV_ASSERT_NEVER(sources_meet_a, hdr_valid && bits_valid)
  `JV_ASSERT(header_alone_a, !hdr_busy || !bits_busy)
  `JV_ASSERT(begin_quiet_a, !frame_begin_i || (out_idle && !bits_busy && !hdr_busy && link_idle))
  `JV_ASSERT_NEVER(headers_meet_a, jpeg_busy && link_busy)
  `JV_ASSERT_NEVER(resend_jpeg_a, resend_i && jpeg_busy)
  `JV_ASSERT_NEVER(lookups_meet_a, link_lk_valid && bits_lk_valid)
  `JV_ASSERT(verdict_once_a, !(hdr_start && (hdr_busy || hdr_issued_q)))
  `JV_ASSERT(frame_done_once_a, !(frame_done_q && frame_over))
  `JV_ASSERT_NEVER(lost_jpeg_a, slice_lost && !link)
  `JV_ASSERT_NEVER(lost_order_a, lost_o.valid && lost_o.first > lost_o.last)

  // a lost slice is reported while its frame is still open, so its rows are pending before the next
  // frame starts
  `JV_ASSERT_NEVER(lost_late_a, lost_o.valid && (done_sent_q || frame_done_q || frame_begin_i))

`ifndef SYNTHESIS
  // every symbol of a link slice names the set of the slice's first symbol
  logic slice_dflt_q;

  always_ff @(posedge clk_i) begin
    if (slice_opened) begin
      slice_dflt_q <= sym_dflt_i;
    end
  end

  `JV_ASSERT_NEVER(slice_set_a,
                   link && sym_valid_i && sym_ready_o && !aborted && sym_dflt_i != slice_dflt_q)
`endif

endmodule

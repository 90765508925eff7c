`include "jv_assert.svh"

module jv_sym_scan
  import jv_pkg::*;
  import jv_sym_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    wr_valid_i,
    input  logic                                    wr_entry_i,
    input  logic           [      2:0]              wr_u_i,
    input  logic           [      7:0][ SIZE_W-1:0] wr_size_i,
    input  logic           [      7:0][VALUE_W-1:0] wr_bits_i,
    input  logic                                    wr_meta_i,
    input  jv_block_meta_t                          wr_meta_data_i,
    input  logic                                    wr_done_i,
    output logic           [      1:0]              entry_full_o,
    output logic                                    sym_valid_o,
    input  logic                                    sym_ready_i,
    output jv_sym_t                                 sym_o,
    output logic           [MCU_W-1:0]              sym_row_o,
    output logic                                    sym_dflt_o,
    output logic                                    hist_valid_o,
    input  logic                                    hist_ready_i,
    output jv_table_e                               hist_table_o,
    output logic           [SYM_W-1:0]              hist_symbol_o,
    output logic                                    hist_frame_end_o,
    output logic                                    mcu_end_o
);

  localparam int unsigned ENTRIES = 2;

  typedef enum logic [1:0] {
    PH_DC,
    PH_AC,
    PH_ROW_END
  } scan_phase_e;

  // block entries by zigzag position
  logic [SIZE_W-1:0] size_q[ENTRIES][BLOCK_COEFS];
  logic [VALUE_W-1:0] bits_q[ENTRIES][BLOCK_COEFS];
  jv_block_meta_t meta_q[ENTRIES];
  logic [ENTRIES-1:0] full_q;
  logic release_entry;
  logic read_entry_q;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic write;

    assign write = wr_valid_i && wr_entry_i == 1'(e);

    for (genvar z = 0; z < BLOCK_COEFS; z++) begin : g_position
      always_ff @(posedge clk_i) begin
        if (write && wr_u_i == 3'(ZIGZAG[z] % 8)) begin
          size_q[e][z] <= wr_size_i[ZIGZAG[z]/8];
          bits_q[e][z] <= wr_bits_i[ZIGZAG[z]/8];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_meta_i && wr_entry_i == 1'(e)) begin
        meta_q[e] <= wr_meta_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else begin
      if (wr_done_i) begin
        full_q[wr_entry_i] <= 1'b1;
      end
      if (release_entry) begin
        full_q[read_entry_q] <= 1'b0;
      end
    end
  end

  assign entry_full_o = full_q;

  // current entry
  logic [BLOCK_COEFS-1:0][SIZE_W-1:0] sizes;
  logic [BLOCK_COEFS-1:0][VALUE_W-1:0] bits;
  logic [BLOCK_COEFS-1:0] nonzero;
  jv_block_meta_t meta;

  always_comb begin
    for (int z = 0; z < BLOCK_COEFS; z++) begin
      sizes[z] = size_q[read_entry_q][z];
      bits[z] = bits_q[read_entry_q][z];
      nonzero[z] = z != 0 && sizes[z] != '0;
    end
  end

  assign meta = meta_q[read_entry_q];

  // scan state
  scan_phase_e phase_q;
  logic [BLOCK_COEFS-1:0] left_q;
  logic [POS_W-1:0] pos_q;
  logic row_slice_last_q;
  logic row_frame_last_q;
  logic [MCU_W-1:0] row_y_q;
  logic row_dflt_q;
  logic end_pending_q;
  logic [SIDE_IDX_W-1:0] side_q;
  logic side_done_q;

  // output registers
  logic sym_valid_q;
  jv_sym_t sym_q;
  logic [MCU_W-1:0] sym_row_q;
  logic sym_dflt_q;
  logic mcu_end_q;
  logic hist_valid_q;
  jv_table_e hist_table_q;
  logic [SYM_W-1:0] hist_symbol_q;
  logic sym_room;
  logic hist_room;

  assign sym_room  = !sym_valid_q || sym_ready_i;
  assign hist_room = !hist_valid_q || hist_ready_i;

  // next symbol
  logic [POS_W-1:0] next_pos;
  logic [POS_W:0] run_end;
  logic zrl;
  logic emit;
  logic emit_code;
  logic block_end;
  logic abort_block;
  logic side_now;
  logic side_end;
  jv_sym_t symbol;

  assign next_pos = lowest_one(left_q);
  assign run_end = {1'b0, pos_q} + (POS_W + 1)'(ZRL_RUN);
  assign zrl = {1'b0, next_pos} > run_end;

  // the side symbols of a link MB come before its first block
  assign side_now = phase_q == PH_DC && meta.side_first && !meta.frame_abort && !side_done_q;
  assign side_end = side_q == meta.side_last;

  always_comb begin
    symbol = '{
        kind: SK_CODE,
        table_id: meta.chroma ? TBL_AC_CHROMA : TBL_AC_LUMA,
        symbol: SYM_EOB,
        extra: '0,
        extra_len: '0,
        mcu_last: 1'b0,
        slice_last: 1'b0,
        frame_last: 1'b0
    };
    emit = 1'b0;
    emit_code = 1'b0;
    block_end = 1'b0;
    unique case (phase_q)
      PH_DC: begin
        if (full_q[read_entry_q] && !end_pending_q) begin
          if (meta.frame_abort) begin
            symbol.kind = SK_ABORT;
            symbol.table_id = TBL_DC_LUMA;
            symbol.slice_last = 1'b1;
            symbol.frame_last = 1'b1;
            emit = sym_room;
          end else if (meta.drop) begin
            // a dropped MB passes as an item of no bits that carries its flags
            symbol.kind = SK_RAW;
            symbol.table_id = TBL_DC_LUMA;
            symbol.mcu_last = meta.last_block;
            emit = sym_room;
            block_end = 1'b1;
          end else if (side_now) begin
            symbol = side_symbol(meta.side, side_q);
            emit = sym_room && hist_room;
            emit_code = emit;
            block_end = side_end && meta.side_only;
            symbol.mcu_last = block_end && meta.last_block;
          end else begin
            symbol.table_id = meta.chroma ? TBL_DC_CHROMA : TBL_DC_LUMA;
            symbol.symbol = SYM_W'(sizes[0]);
            symbol.extra = EXTRA_W'(bits[0]);
            symbol.extra_len = CLEN_W'(sizes[0]);
            emit = sym_room && hist_room;
            emit_code = emit;
          end
        end
      end
      PH_AC: begin
        emit = sym_room && hist_room;
        emit_code = emit;
        if (left_q == '0) begin
          block_end = 1'b1;
        end else if (zrl) begin
          symbol.symbol = SYM_ZRL;
        end else begin
          symbol.symbol = {4'(next_pos - pos_q - 1'b1), sizes[next_pos]};
          symbol.extra = EXTRA_W'(bits[next_pos]);
          symbol.extra_len = CLEN_W'(sizes[next_pos]);
          block_end = next_pos == POS_W'(LAST_POS);
        end
        symbol.mcu_last = block_end && meta.last_block;
      end
      PH_ROW_END: begin
        symbol.kind = SK_ROW_END;
        symbol.table_id = TBL_DC_LUMA;
        symbol.slice_last = row_slice_last_q;
        symbol.frame_last = row_frame_last_q;
        emit = sym_room;
      end
      default: ;
    endcase
  end

  assign abort_block   = phase_q == PH_DC && meta.frame_abort;
  assign release_entry = emit && (abort_block || block_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_DC;
      read_entry_q <= 1'b0;
      left_q <= '0;
      pos_q <= '0;
      row_slice_last_q <= 1'b0;
      row_frame_last_q <= 1'b0;
      row_y_q <= '0;
      row_dflt_q <= 1'b0;
      side_q <= '0;
      side_done_q <= 1'b0;
    end else if (emit) begin
      unique case (phase_q)
        PH_DC: begin
          if (side_now) begin
            side_q <= side_end ? '0 : side_q + 1'b1;
            side_done_q <= side_end && !meta.side_only;
          end else if (!meta.frame_abort && !meta.drop) begin
            phase_q <= PH_AC;
            left_q <= meta.dc_only ? '0 : nonzero;
            pos_q <= '0;
            side_done_q <= 1'b0;
          end
        end
        PH_AC: begin
          if (zrl && left_q != '0) begin
            pos_q <= pos_q + POS_W'(ZRL_RUN);
          end else if (left_q != '0) begin
            left_q[next_pos] <= 1'b0;
            pos_q <= next_pos;
          end
        end
        default: phase_q <= PH_DC;
      endcase
      if (block_end) begin
        phase_q <= meta.last_block && meta.last_in_row ? PH_ROW_END : PH_DC;
        row_slice_last_q <= meta.last_in_slice;
        row_frame_last_q <= meta.last_in_frame;
        row_y_q <= meta.mcu_y;
        row_dflt_q <= meta.dflt_set;
      end
      if (release_entry) begin
        read_entry_q <= !read_entry_q;
      end
    end
  end

  // symbol and histogram outputs
  logic mcu_end;
  logic frame_end;

  assign mcu_end = abort_block || phase_q == PH_ROW_END ||
      (block_end && meta.last_block && !meta.last_in_row);
  assign frame_end = abort_block || (phase_q == PH_ROW_END && row_frame_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q   <= 1'b0;
      hist_valid_q  <= 1'b0;
      end_pending_q <= 1'b0;
    end else begin
      if (emit) begin
        sym_valid_q <= 1'b1;
      end else if (sym_ready_i) begin
        sym_valid_q <= 1'b0;
      end
      if (emit_code) begin
        hist_valid_q <= 1'b1;
      end else if (hist_ready_i) begin
        hist_valid_q <= 1'b0;
      end
      // the frame end follows the last histogram event, so it waits for the event register
      if (emit && frame_end) begin
        end_pending_q <= 1'b1;
      end else if (!hist_valid_q) begin
        end_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      sym_q <= symbol;
      sym_row_q <= phase_q == PH_ROW_END ? row_y_q : meta.mcu_y;
      sym_dflt_q <= phase_q == PH_ROW_END ? row_dflt_q : meta.dflt_set;
      mcu_end_q <= mcu_end;
    end
    if (emit_code) begin
      hist_table_q  <= symbol.table_id;
      hist_symbol_q <= symbol.symbol;
    end
  end

  assign sym_valid_o = sym_valid_q;
  assign sym_o = sym_q;
  assign sym_row_o = sym_row_q;
  assign sym_dflt_o = sym_dflt_q;
  assign hist_valid_o = hist_valid_q;
  assign hist_table_o = hist_table_q;
  assign hist_symbol_o = hist_symbol_q;
  assign hist_frame_end_o = end_pending_q && !hist_valid_q;
  assign mcu_end_o = sym_valid_q && sym_ready_i && mcu_end_q;

  // checks
  `JV_ASSERT_HS(sym_hs_a, sym_valid_o, sym_ready_i, {sym_o, sym_row_o, sym_dflt_o})
  `JV_ASSERT_HS(hist_hs_a, hist_valid_o, hist_ready_i, {hist_table_o, hist_symbol_o})
  `JV_ASSERT_NEVER(entry_overwrite_a, wr_valid_i && full_q[wr_entry_i])
  `JV_ASSERT_NEVER(entry_unread_a,
                   phase_q != PH_DC && phase_q != PH_ROW_END && !full_q[read_entry_q])
  `JV_ASSERT_NEVER(emit_stalled_a, emit && !sym_room)
  `JV_ASSERT_NEVER(hist_stalled_a, emit_code && !hist_room)
  `JV_ASSERT_NEVER(frame_end_overlap_a, hist_frame_end_o && emit_code)
  `JV_ASSERT_NEVER(side_range_a, side_now && side_q > meta.side_last)
  `JV_ASSERT_NEVER(side_left_a, phase_q != PH_DC && (side_q != '0 || side_done_q))
  `JV_COVER(back_to_back_c, sym_valid_o && sym_ready_i ##1 sym_valid_o && sym_ready_i)

endmodule

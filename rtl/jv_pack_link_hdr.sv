`include "jv_assert.svh"

module jv_pack_link_hdr
  import jv_pkg::*;
  import jv_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   start_i,
    input  logic                   room_i,
    input  logic [      DIM_W-1:0] width_i,
    input  logic [      DIM_W-1:0] height_i,
    input  logic [      MCU_W-1:0] rows_i,
    input  logic [      MCU_W-1:0] cols_i,
    input  logic [FRAME_NUM_W-1:0] frame_num_i,
    input  logic [   SET_ID_W-1:0] set_id_i,
    input  logic                   carry_i,
    input  logic                   resend_i,
    input  logic [MAX_MB_COLS-1:0] left_map_i,
    output logic                   busy_o,
    output logic                   done_o,

    // table reads
    output logic                   qt_rd_en_o,
    output logic                   qt_rd_table_o,
    output logic      [       5:0] qt_rd_index_o,
    input  logic      [   Q_W-1:0] qt_rd_data_i,
    output logic                   lk_valid_o,
    output jv_table_e              lk_table_o,
    output logic      [ SYM_W-1:0] lk_symbol_o,
    input  logic      [CLEN_W-1:0] lk_len_i,
    input  logic                   lk_perr_i,

    // one byte per cycle, the parity flag with the byte of a failed read
    output logic            grp_valid_o,
    output logic      [7:0] grp_byte_o,
    output logic            grp_last_o,
    output logic            grp_perr_o,
    output jv_tuser_t       grp_tuser_o
);

  typedef enum logic [2:0] {
    LH_IDLE,
    LH_LEAD,
    LH_QT,
    LH_SET,
    LH_LENGTH,
    LH_MAP
  } state_e;

  localparam logic [7:0] LEAD_LAST = 8'd10;
  localparam logic [7:0] QT_LAST = 8'd127;
  localparam logic [7:0] SET_LAST = 8'd1;
  localparam logic [SYM_W-1:0] DC_LAST = SYM_W'(DC_SYMS - 1);
  localparam logic [SYM_W-1:0] AC_LAST = 8'hFA;
  localparam logic [SYM_W-1:0] SIDE_LAST = SYM_W'(SIDE_SYMS - 1);
  localparam logic [3:0] AC_SIZE_LAST = 4'd10;
  localparam logic [3:0] RUN_ZRL = 4'd15;
  localparam int unsigned MAP_BYTES = MAX_MB_COLS / 8;
  localparam int unsigned MAP_IDX_W = $clog2(MAP_BYTES);

  state_e state_q;
  logic [7:0] index_q;
  jv_table_e table_q;
  logic [SYM_W-1:0] symbol_q;
  logic carry_q;
  logic [MAP_IDX_W-1:0] map_last_q;
  logic issue;
  logic last_byte;
  logic table_end;
  logic [SYM_W-1:0] symbol_next;
  logic [7:0] const_byte;
  jv_hdr_source_e source;

  assign issue = state_q != LH_IDLE && room_i;

  // sync, frame number, size and rows per slice
  function automatic logic [7:0] lead_byte(logic [7:0] index, logic [15:0] frame_num,
                                           logic [15:0] width, logic [15:0] height,
                                           logic [15:0] rows);
    logic [7:0] lead;
    case (index)
      8'd0: lead = LINK_SYNC0;
      8'd1: lead = LINK_SYNC1;
      8'd2: lead = LINK_KIND_HEADER;
      8'd3: lead = frame_num[15:8];
      8'd4: lead = frame_num[7:0];
      8'd5: lead = width[15:8];
      8'd6: lead = width[7:0];
      8'd7: lead = height[15:8];
      8'd8: lead = height[7:0];
      8'd9: lead = rows[15:8];
      default: lead = rows[7:0];
    endcase
    return lead;
  endfunction

  // left map, column 8j in bit 7 of byte j
  logic [MAP_BYTES-1:0][7:0] map_bytes;

  always_comb begin
    for (int j = 0; j < MAP_BYTES; j++) begin
      for (int b = 0; b < 8; b++) begin
        map_bytes[j][7-b] = left_map_i[8*j+b];
      end
    end
  end

  // code lengths in ascending symbol value, where ZRL sits between run 14 and run 15
  always_comb begin
    table_end   = 1'b0;
    symbol_next = symbol_q + 1'b1;
    unique case (table_q)
      TBL_DC_LUMA, TBL_DC_CHROMA: table_end = symbol_q == DC_LAST;
      TBL_AC_LUMA, TBL_AC_CHROMA: begin
        table_end = symbol_q == AC_LAST;
        if (symbol_q[3:0] == AC_SIZE_LAST) begin
          symbol_next[7:4] = symbol_q[7:4] + 1'b1;
          symbol_next[3:0] = symbol_q[7:4] + 1'b1 == RUN_ZRL ? 4'd0 : 4'd1;
        end
      end
      default: table_end = symbol_q == SIDE_LAST;
    endcase
  end

  always_comb begin
    const_byte = 8'h00;
    source = HDR_CONST;
    last_byte = 1'b0;
    unique case (state_q)
      LH_LEAD: begin
        const_byte = lead_byte(index_q, frame_num_i, 16'(width_i), 16'(height_i), 16'(rows_i));
      end
      LH_QT:   source = HDR_QT;
      LH_SET:    const_byte = index_q[0] ? {7'b0, carry_q} : set_id_i;
      LH_LENGTH: source = HDR_TABLE;
      LH_MAP: begin
        const_byte = map_bytes[index_q[MAP_IDX_W-1:0]];
        last_byte  = index_q[MAP_IDX_W-1:0] == map_last_q;
      end
      default: ;
    endcase
  end

  assign qt_rd_en_o = issue && state_q == LH_QT;
  assign qt_rd_table_o = index_q[6];
  assign qt_rd_index_o = natural_index(index_q[5:0]);
  assign lk_valid_o = issue && state_q == LH_LENGTH;
  assign lk_table_o = table_q;
  assign lk_symbol_o = symbol_q;

  // byte sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LH_IDLE;
      index_q <= '0;
      table_q <= TBL_DC_LUMA;
      symbol_q <= '0;
      carry_q <= 1'b0;
      map_last_q <= '0;
    end else if (start_i) begin
      state_q <= LH_LEAD;
      index_q <= '0;
      table_q <= TBL_DC_LUMA;
      symbol_q <= '0;
      carry_q <= carry_i || resend_i;
      map_last_q <= MAP_IDX_W'((cols_i - 1'b1) >> 3);
    end else begin
      // the resend request may rise after the start, so it is taken up to the set bytes
      if (resend_i && (state_q == LH_LEAD || state_q == LH_QT)) begin
        carry_q <= 1'b1;
      end
      if (issue) begin
        index_q <= index_q + 1'b1;
        unique case (state_q)
          LH_LEAD: begin
            if (index_q == LEAD_LAST) begin
              state_q <= LH_QT;
              index_q <= '0;
            end
          end
          LH_QT: begin
            if (index_q == QT_LAST) begin
              state_q <= LH_SET;
              index_q <= '0;
            end
          end
          LH_SET: begin
            if (index_q == SET_LAST) begin
              state_q <= carry_q ? LH_LENGTH : LH_MAP;
              index_q <= '0;
            end
          end
          LH_LENGTH: begin
            symbol_q <= symbol_next;
            if (table_end) begin
              symbol_q <= '0;
              if (table_q == TBL_SIDE) begin
                state_q <= LH_MAP;
                index_q <= '0;
              end else begin
                table_q <= jv_table_e'(table_q + 1'b1);
              end
            end
          end
          LH_MAP: begin
            if (last_byte) begin
              state_q <= LH_IDLE;
            end
          end
          default: state_q <= LH_IDLE;
        endcase
      end
    end
  end

  assign busy_o = state_q != LH_IDLE;
  assign done_o = issue && last_byte;

  // read latency alignment
  logic length_taken;
  logic perr_q;

  jv_pack_hdr_align u_align (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (issue),
      .source_i     (source),
      .byte_i       (const_byte),
      .last_i       (last_byte),
      .qt_data_i    (qt_rd_data_i),
      .table_data_i (8'(lk_len_i)),
      .valid_o      (grp_valid_o),
      .byte_o       (grp_byte_o),
      .last_o       (grp_last_o),
      .table_taken_o(length_taken)
  );

  // parity flag beside the byte of a failed read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_q <= 1'b0;
    end else begin
      perr_q <= length_taken && lk_perr_i;
    end
  end

  assign grp_perr_o  = perr_q;
  assign grp_tuser_o = packet_tuser(PKT_LINK_HEADER, frame_num_i, '0);

  // checks
  `JV_ASSERT(start_idle_a, !start_i || state_q == LH_IDLE)
  `JV_ASSERT(map_stable_a, state_q == LH_MAP |-> $stable(left_map_i))
  `JV_ASSERT_NEVER(map_column0_a, state_q == LH_MAP && left_map_i[0])
  `JV_ASSERT(map_cols_a, !start_i || (cols_i != '0 && cols_i <= MCU_W'(MAX_MB_COLS)))
  `JV_ASSERT(perr_valid_a, !perr_q || grp_valid_o)
  `JV_ASSERT(length_range_a, !(length_taken && !lk_perr_i) || lk_len_i <= CLEN_W'(CODE_W))

endmodule

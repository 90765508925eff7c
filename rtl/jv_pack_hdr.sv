`include "jv_assert.svh"

module jv_pack_hdr
  import jv_pkg::*;
  import jv_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         start_i,
    input  logic                         room_i,
    input  jv_chroma_e                   chroma_i,
    input  logic       [      DIM_W-1:0] width_i,
    input  logic       [      DIM_W-1:0] height_i,
    input  logic       [      MCU_W-1:0] mcu_cols_i,
    input  logic       [FRAME_NUM_W-1:0] frame_num_i,
    output logic                         busy_o,
    output logic                         done_o,

    // table reads
    output logic                qt_rd_en_o,
    output logic                qt_rd_table_o,
    output logic [    5:0]      qt_rd_index_o,
    input  logic [Q_W-1:0]      qt_rd_data_i,
    output logic                dht_rd_en_o,
    output logic [    1:0]      dht_rd_table_o,
    output logic [    7:0]      dht_rd_index_o,
    input  logic [    7:0]      dht_rd_data_i,
    input  logic [    3:0][7:0] dht_count_i,

    // one byte per cycle
    output logic            grp_valid_o,
    output logic      [7:0] grp_byte_o,
    output logic            grp_last_o,
    output jv_tuser_t       grp_tuser_o
);

  typedef enum logic [2:0] {
    HS_IDLE,
    HS_LEAD,
    HS_QT_ID,
    HS_QT,
    HS_HT_LEAD,
    HS_HT_ID,
    HS_HT,
    HS_TAIL
  } state_e;

  // byte counts of the fixed parts
  localparam logic [7:0] LEAD_LAST = 8'd5;
  localparam logic [7:0] QT_LAST = 8'd63;
  localparam logic [7:0] HT_LEAD_LAST = 8'd3;
  localparam logic [7:0] BITS_LAST = 8'd15;
  localparam logic [7:0] TAIL_LAST_GRAY = 8'd28;
  localparam logic [7:0] TAIL_LAST_COLOR = 8'd38;

  state_e state_q;
  logic [7:0] index_q;
  logic [1:0] table_q;
  logic gray;
  logic issue;
  logic last_byte;
  logic [15:0] dht_length_q;
  logic [7:0] const_byte;
  jv_hdr_source_e source;
  logic [7:0] tail_last;
  logic [7:0] ht_last;

  assign gray = chroma_i == CF_GRAY;
  assign issue = state_q != HS_IDLE && room_i;
  assign tail_last = gray ? TAIL_LAST_GRAY : TAIL_LAST_COLOR;
  assign ht_last = BITS_LAST + dht_count_i[table_q];

  // SOF0, DRI and SOS
  function automatic logic [7:0] tail_byte(logic [7:0] index, jv_chroma_e chroma,
                                           logic [15:0] height, logic [15:0] width,
                                           logic [15:0] columns);
    logic [7:0] sampling;
    logic [7:0] tail;
    case (chroma)
      CF_420:  sampling = 8'h22;
      CF_422:  sampling = 8'h21;
      default: sampling = 8'h11;
    endcase
    if (chroma == CF_GRAY) begin
      case (index)
        8'd0, 8'd13, 8'd19: tail = 8'hFF;
        8'd1: tail = 8'hC0;
        8'd3: tail = 8'h0B;
        8'd4: tail = 8'h08;
        8'd5: tail = height[15:8];
        8'd6: tail = height[7:0];
        8'd7: tail = width[15:8];
        8'd8: tail = width[7:0];
        8'd9, 8'd10, 8'd23, 8'd24: tail = 8'h01;
        8'd11: tail = 8'h11;
        8'd14: tail = 8'hDD;
        8'd16: tail = 8'h04;
        8'd17: tail = columns[15:8];
        8'd18: tail = columns[7:0];
        8'd20: tail = 8'hDA;
        8'd22: tail = 8'h08;
        8'd27: tail = 8'h3F;
        default: tail = 8'h00;
      endcase
    end else begin
      case (index)
        8'd0, 8'd19, 8'd25: tail = 8'hFF;
        8'd1: tail = 8'hC0;
        8'd3: tail = 8'h11;
        8'd4: tail = 8'h08;
        8'd5: tail = height[15:8];
        8'd6: tail = height[7:0];
        8'd7: tail = width[15:8];
        8'd8: tail = width[7:0];
        8'd9, 8'd16, 8'd29, 8'd34: tail = 8'h03;
        8'd10, 8'd15, 8'd18, 8'd30: tail = 8'h01;
        8'd11: tail = sampling;
        8'd13, 8'd32: tail = 8'h02;
        8'd14, 8'd17, 8'd33, 8'd35: tail = 8'h11;
        8'd20: tail = 8'hDD;
        8'd22: tail = 8'h04;
        8'd23: tail = columns[15:8];
        8'd24: tail = columns[7:0];
        8'd26: tail = 8'hDA;
        8'd28: tail = 8'h0C;
        8'd37: tail = 8'h3F;
        default: tail = 8'h00;
      endcase
    end
    return tail;
  endfunction

  // DHT length from the table sizes of the frame's set
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      if (gray) begin
        dht_length_q <= 16'd36 + 16'(dht_count_i[0]) + 16'(dht_count_i[1]);
      end else begin
        dht_length_q <= 16'd70 + 16'(dht_count_i[0]) + 16'(dht_count_i[1]) +
            16'(dht_count_i[2]) + 16'(dht_count_i[3]);
      end
    end
  end

  // byte source of the current step
  always_comb begin
    const_byte = 8'h00;
    source = HDR_CONST;
    last_byte = 1'b0;
    case (state_q)
      HS_LEAD: begin
        case (index_q[2:0])
          3'd0, 3'd2: const_byte = 8'hFF;
          3'd1: const_byte = 8'hD8;
          3'd3: const_byte = 8'hDB;
          3'd5: const_byte = gray ? 8'd67 : 8'd132;
          default: const_byte = 8'h00;
        endcase
      end
      HS_QT_ID: const_byte = {7'b0, table_q[0]};
      HS_QT: source = HDR_QT;
      HS_HT_LEAD: begin
        case (index_q[1:0])
          2'd0: const_byte = 8'hFF;
          2'd1: const_byte = 8'hC4;
          2'd2: const_byte = dht_length_q[15:8];
          default: const_byte = dht_length_q[7:0];
        endcase
      end
      HS_HT_ID: const_byte = {3'b0, table_q[0], 3'b0, table_q[1]};
      HS_HT: source = HDR_TABLE;
      HS_TAIL: begin
        const_byte = tail_byte(index_q, chroma_i, 16'(height_i), 16'(width_i), 16'(mcu_cols_i));
        last_byte  = index_q == tail_last;
      end
      default: const_byte = 8'h00;
    endcase
  end

  assign qt_rd_en_o = issue && state_q == HS_QT;
  assign qt_rd_table_o = table_q[0];
  assign qt_rd_index_o = natural_index(index_q[5:0]);
  assign dht_rd_en_o = issue && state_q == HS_HT;
  assign dht_rd_table_o = table_q;
  assign dht_rd_index_o = index_q;

  // segment sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HS_IDLE;
      index_q <= '0;
      table_q <= '0;
    end else if (start_i) begin
      state_q <= HS_LEAD;
      index_q <= '0;
      table_q <= '0;
    end else if (issue) begin
      index_q <= index_q + 1'b1;
      case (state_q)
        HS_LEAD: begin
          if (index_q == LEAD_LAST) begin
            state_q <= HS_QT_ID;
          end
        end
        HS_QT_ID: begin
          state_q <= HS_QT;
          index_q <= '0;
        end
        HS_QT: begin
          if (index_q == QT_LAST) begin
            index_q <= '0;
            if (table_q == 2'd0 && !gray) begin
              state_q <= HS_QT_ID;
              table_q <= 2'd1;
            end else begin
              state_q <= HS_HT_LEAD;
              table_q <= 2'd0;
            end
          end
        end
        HS_HT_LEAD: begin
          if (index_q == HT_LEAD_LAST) begin
            state_q <= HS_HT_ID;
          end
        end
        HS_HT_ID: begin
          state_q <= HS_HT;
          index_q <= '0;
        end
        HS_HT: begin
          if (index_q == ht_last) begin
            index_q <= '0;
            if (table_q == 2'd3 || (table_q == 2'd1 && gray)) begin
              state_q <= HS_TAIL;
            end else begin
              state_q <= HS_HT_ID;
              table_q <= table_q + 1'b1;
            end
          end
        end
        HS_TAIL: begin
          if (last_byte) begin
            state_q <= HS_IDLE;
          end
        end
        default: state_q <= HS_IDLE;
      endcase
    end
  end

  assign busy_o = state_q != HS_IDLE;
  assign done_o = issue && last_byte;

  // read latency alignment
  // verilator lint_off UNUSEDSIGNAL
  // the DHT store has no parity flag to follow its bytes
  logic dht_taken;
  // verilator lint_on UNUSEDSIGNAL

  jv_pack_hdr_align u_align (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (issue),
      .source_i     (source),
      .byte_i       (const_byte),
      .last_i       (last_byte),
      .qt_data_i    (qt_rd_data_i),
      .table_data_i (dht_rd_data_i),
      .valid_o      (grp_valid_o),
      .byte_o       (grp_byte_o),
      .last_o       (grp_last_o),
      .table_taken_o(dht_taken)
  );

  assign grp_tuser_o = packet_tuser(PKT_JPEG_HEADER, frame_num_i, '0);

  // checks
  `JV_ASSERT(start_idle_a, !start_i || state_q == HS_IDLE)
  `JV_ASSERT(ht_count_a, !(state_q == HS_HT && table_q[0]) || dht_count_i[table_q] <= 8'(AC_SYMS))
  `JV_ASSERT(dc_count_a, !(state_q == HS_HT && !table_q[0]) || dht_count_i[table_q] <= 8'(DC_SYMS))

endmodule

`include "jv_assert.svh"

module jv_intra_line
  import jv_pkg::*;
  import jv_intra_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic     [LINE_ADDR_W-1:0] column_i,
    input  logic                       cm_valid_i,
    input  logic     [PART_BEAT_W-1:0] cm_beat_i,
    input  logic     [     REC_DW-1:0] cm_data_i,
    output logic                       above_ready_o,
    output jv_edge_t                   above_o,
    output jv_edge_t                   left_o,
    output logic     [      PIX_W-1:0] corner_o,
    output logic                       written_o
);

  localparam int unsigned HALF_W = REC_DW / 2;
  localparam int unsigned LAST_LUMA_BEAT = LUMA_BEATS - 1;
  localparam int unsigned CR_BEAT = LUMA_BEATS + CHROMA_SIZE / 2;
  localparam int unsigned LAST_CB_BEAT = CR_BEAT - 1;
  localparam int unsigned LAST_BEAT = PART_BEATS - 1;

  // commit beats
  logic [LINE_ADDR_W-1:0] column_q;
  logic write_q;
  logic [MB_SIZE-1:0][PIX_W-1:0] luma_bottom_q;
  logic [CHROMA_SIZE-1:0][PIX_W-1:0] cb_bottom_q;
  logic [CHROMA_SIZE-1:0][PIX_W-1:0] cr_bottom_q;
  jv_edge_t left_q;
  logic last_beat;

  assign last_beat = cm_valid_i && cm_beat_i == PART_BEAT_W'(LAST_BEAT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= last_beat;
    end
  end

  // a chroma beat holds two rows, the even one in the low half. the planes
  // start at beats 16 and 20, so the low beat bits count the row pair
  logic [2:0] even_row;
  logic [2:0] odd_row;

  assign even_row = {cm_beat_i[1:0], 1'b0};
  assign odd_row  = {cm_beat_i[1:0], 1'b1};

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      column_q <= column_i;
    end
    if (cm_valid_i) begin
      if (cm_beat_i < PART_BEAT_W'(LUMA_BEATS)) begin
        left_q.luma[4'(cm_beat_i)] <= cm_data_i[REC_DW-1-:PIX_W];
      end else if (cm_beat_i < PART_BEAT_W'(CR_BEAT)) begin
        left_q.cb[even_row] <= cm_data_i[HALF_W-1-:PIX_W];
        left_q.cb[odd_row]  <= cm_data_i[REC_DW-1-:PIX_W];
      end else begin
        left_q.cr[even_row] <= cm_data_i[HALF_W-1-:PIX_W];
        left_q.cr[odd_row]  <= cm_data_i[REC_DW-1-:PIX_W];
      end
      if (cm_beat_i == PART_BEAT_W'(LAST_LUMA_BEAT)) begin
        luma_bottom_q <= cm_data_i;
      end
      if (cm_beat_i == PART_BEAT_W'(LAST_CB_BEAT)) begin
        cb_bottom_q <= cm_data_i[REC_DW-1:HALF_W];
      end
      if (cm_beat_i == PART_BEAT_W'(LAST_BEAT)) begin
        cr_bottom_q <= cm_data_i[REC_DW-1:HALF_W];
      end
    end
  end

  // top line buffer, read at the start of an MB and written after its commit
  logic ram_en;
  logic [LINE_ADDR_W-1:0] ram_addr;
  jv_edge_t ram_wdata;
  jv_edge_t ram_rdata;

  assign ram_en = start_i || write_q;
  assign ram_addr = write_q ? column_q : column_i;
  assign ram_wdata = '{cr: cr_bottom_q, cb: cb_bottom_q, luma: luma_bottom_q};

  jv_ram_1p #(
      .DEPTH(LINE_DEPTH),
      .WIDTH($bits(jv_edge_t))
  ) u_line (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (write_q),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // the entry above the previous MB is rewritten by that MB's commit before
  // this MB starts, so its last luma sample is kept here as the next corner
  logic read_q;
  logic above_ready_q;
  jv_edge_t above_q;
  logic [PIX_W-1:0] corner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      above_ready_q <= 1'b0;
    end else begin
      read_q <= start_i;
      if (start_i) begin
        above_ready_q <= 1'b0;
      end else if (read_q) begin
        above_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      corner_q <= above_q.luma[MB_SIZE-1];
    end
    if (read_q) begin
      above_q <= ram_rdata;
    end
  end

  assign above_ready_o = above_ready_q;
  assign above_o = above_q;
  assign left_o = left_q;
  assign corner_o = corner_q;
  assign written_o = write_q;

  // checks
  `JV_ASSERT_NEVER(port_clash_a, start_i && write_q)
  `JV_ASSERT_NEVER(beat_range_a, cm_valid_i && cm_beat_i > PART_BEAT_W'(LAST_BEAT))
  `JV_ASSERT_KNOWN(written_known_a, written_o)

endmodule

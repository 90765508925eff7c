`include "jv_assert.svh"

module jv_huff_len
  import jv_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input jv_set_e cur_set_i,

    // length lanes
    input  logic      [LEN_LANES-1:0]             rd_valid_i,
    input  logic      [LEN_LANES-1:0]             rd_dflt_i,
    input  jv_table_e [LEN_LANES-1:0]             rd_table_i,
    input  logic      [LEN_LANES-1:0][ SYM_W-1:0] rd_symbol_i,
    output logic      [LEN_LANES-1:0][CLEN_W-1:0] rd_len_o,

    // default set
    output logic [LEN_LANES-1:0][CODE_INDEX_W-1:0] rom_index_o,
    input logic [LEN_LANES-1:0][CLEN_W-1:0] rom_len_i,

    // builder writes
    input logic                    wr_valid_i,
    input logic                    wr_half_i,
    input logic [CODE_INDEX_W-1:0] wr_index_i,
    input logic [      CLEN_W-1:0] wr_len_i
);

  // each lane reads its own copy of each half. eight lengths share a RAM word, so a copy of
  // 52 x 40 bits takes one fakeregfile_64x64 instead of four fakeregfile_128x64
  localparam int unsigned PACK = 8;
  localparam int unsigned SUB_W = $clog2(PACK);
  localparam int unsigned WORDS = (CODE_ENTRIES + PACK - 1) / PACK;
  localparam int unsigned WORD_W = PACK * CLEN_W;
  localparam int unsigned WORD_AW = CODE_INDEX_W - SUB_W;

  logic [LEN_LANES-1:0][1:0][PACK-1:0][CLEN_W-1:0] copy_rd_data;

  // builder writes per half
  logic [WORD_AW-1:0] wr_addr;
  logic [1:0] half_wr;
  logic [1:0] half_merge;

  assign wr_addr = wr_index_i[CODE_INDEX_W-1:SUB_W];

  // write merge
  // the wrapper has no write mask, so a builder write reads its word from the lane 0 copy and
  // writes the merged word into every copy of the half in the next cycle. a write to the word
  // merged in the cycle before takes that word, because the RAM still returns the old one
  logic merge_valid_q;
  logic merge_half_q;
  logic [WORD_AW-1:0] merge_addr_q;
  logic [SUB_W-1:0] merge_sub_q;
  logic [CLEN_W-1:0] merge_len_q;
  logic merge_forward_q;
  logic [PACK-1:0][CLEN_W-1:0] merge_last_q;
  logic [PACK-1:0][CLEN_W-1:0] merge_base;
  logic [PACK-1:0][CLEN_W-1:0] merge_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      merge_half_q    <= wr_half_i;
      merge_addr_q    <= wr_addr;
      merge_sub_q     <= wr_index_i[SUB_W-1:0];
      merge_len_q     <= wr_len_i;
      merge_forward_q <= merge_valid_q && merge_half_q == wr_half_i && merge_addr_q == wr_addr;
    end
    if (merge_valid_q) begin
      merge_last_q <= merge_word;
    end
  end

  assign merge_base = merge_forward_q ? merge_last_q : copy_rd_data[0][merge_half_q];

  always_comb begin
    merge_word = merge_base;
    merge_word[merge_sub_q] = merge_len_q;
  end

  for (genvar half = 0; half < 2; half++) begin : g_half_wr
    assign half_wr[half]    = wr_valid_i && wr_half_i == 1'(half);
    assign half_merge[half] = merge_valid_q && merge_half_q == 1'(half);
  end

  for (genvar lane = 0; lane < LEN_LANES; lane++) begin : g_lane
    logic [CODE_INDEX_W-1:0] index;
    logic index_valid;
    logic s1_valid_q;
    logic s1_hit_q;
    jv_set_e s1_set_q;
    logic [CODE_INDEX_W-1:0] s1_index_q;
    logic [SUB_W-1:0] s1_sub;
    logic [CLEN_W-1:0] len_q;

    jv_huff_index u_index (
        .table_i (rd_table_i[lane]),
        .symbol_i(rd_symbol_i[lane]),
        .index_o (index),
        .valid_o (index_valid)
    );

    // word read with the entry index
    for (genvar half = 0; half < 2; half++) begin : g_half
      logic read;
      logic merge_read;
      logic ram_rd_en;
      logic [WORD_AW-1:0] ram_rd_addr;

      assign read = rd_valid_i[lane] && !rd_dflt_i[lane]
          && cur_set_i == (half == 0 ? SET_HALF0 : SET_HALF1);
      assign merge_read = lane == 0 && half_wr[half];
      assign ram_rd_en = read || merge_read;
      assign ram_rd_addr = merge_read ? wr_addr : index[CODE_INDEX_W-1:SUB_W];

      jv_ram_1r1w #(
          .DEPTH(WORDS),
          .WIDTH(WORD_W),
          .MACRO(1'b1)
      ) u_ram (
          .clk_i    (clk_i),
          .wr_en_i  (half_merge[half]),
          .wr_addr_i(merge_addr_q),
          .wr_data_i(merge_word),
          .rd_en_i  (ram_rd_en),
          .rd_addr_i(ram_rd_addr),
          .rd_data_o(copy_rd_data[lane][half])
      );

      // the builder writes only the back half, so a read never meets a write of its half
      `JV_ASSERT_NEVER(read_write_a, read && (half_wr[half] || half_merge[half]))
    end

    // stage 1, entry index
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s1_valid_q <= 1'b0;
      end else begin
        s1_valid_q <= rd_valid_i[lane];
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_valid_i[lane]) begin
        s1_hit_q   <= index_valid;
        s1_set_q   <= rd_dflt_i[lane] ? SET_DEFAULT : cur_set_i;
        s1_index_q <= index;
      end
    end

    assign rom_index_o[lane] = s1_index_q;
    assign s1_sub = s1_index_q[SUB_W-1:0];

    // stage 2, length
    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        if (!s1_hit_q) begin
          len_q <= '0;
        end else if (s1_set_q == SET_HALF0) begin
          len_q <= copy_rd_data[lane][0][s1_sub];
        end else if (s1_set_q == SET_HALF1) begin
          len_q <= copy_rd_data[lane][1][s1_sub];
        end else begin
          len_q <= rom_len_i[lane];
        end
      end
    end

    assign rd_len_o[lane] = len_q;
  end

  // checks
  if (2 ** WORD_AW < WORDS || 2 ** (WORD_AW - 1) >= WORDS) begin : g_size_error
    $error("jv_huff_len: the word address does not match the word count");
  end

  `JV_ASSERT(wr_index_a, !wr_valid_i || wr_index_i < CODE_INDEX_W'(CODE_ENTRIES))
  `JV_ASSERT_NEVER(write_current_a, wr_valid_i && cur_set_i == (wr_half_i ? SET_HALF1 : SET_HALF0))

endmodule

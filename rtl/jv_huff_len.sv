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

  // keep both halves in flops, because all four lanes read a half in every cycle and no
  // RAM wrapper offers four read ports. each half is 2,060 bits, under the 4,096-bit limit
  logic [CODE_ENTRIES-1:0][CLEN_W-1:0] half0_q;
  logic [CODE_ENTRIES-1:0][CLEN_W-1:0] half1_q;

  always_ff @(posedge clk_i) begin
    if (wr_valid_i && !wr_half_i) begin
      half0_q[wr_index_i] <= wr_len_i;
    end
    if (wr_valid_i && wr_half_i) begin
      half1_q[wr_index_i] <= wr_len_i;
    end
  end

  for (genvar lane = 0; lane < LEN_LANES; lane++) begin : g_lane
    logic [CODE_INDEX_W-1:0] index;
    logic index_valid;
    logic s1_valid_q;
    logic s1_hit_q;
    jv_set_e s1_set_q;
    logic [CODE_INDEX_W-1:0] s1_index_q;
    logic [CLEN_W-1:0] len_q;

    jv_huff_index u_index (
        .table_i (rd_table_i[lane]),
        .symbol_i(rd_symbol_i[lane]),
        .index_o (index),
        .valid_o (index_valid)
    );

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

    // stage 2, length
    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        if (!s1_hit_q) begin
          len_q <= '0;
        end else if (s1_set_q == SET_HALF0) begin
          len_q <= half0_q[s1_index_q];
        end else if (s1_set_q == SET_HALF1) begin
          len_q <= half1_q[s1_index_q];
        end else begin
          len_q <= rom_len_i[lane];
        end
      end
    end

    assign rd_len_o[lane] = len_q;
  end

  // checks
  if (CODE_ENTRIES * CLEN_W > jv_ram_pkg::FLOP_BITS) begin : g_size_error
    $error("jv_huff_len: a length array exceeds the flop limit");
  end

  `JV_ASSERT(wr_index_a, !wr_valid_i || wr_index_i < CODE_INDEX_W'(CODE_ENTRIES))

endmodule

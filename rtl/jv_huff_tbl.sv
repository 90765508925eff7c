`include "jv_assert.svh"

module jv_huff_tbl
  import jv_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input jv_set_e cur_set_i,

    // look-up, in the default set when lk_dflt_i is set
    input  logic                   lk_valid_i,
    input  logic                   lk_dflt_i,
    input  jv_table_e              lk_table_i,
    input  logic      [ SYM_W-1:0] lk_symbol_i,
    output logic      [CODE_W-1:0] lk_code_o,
    output logic      [CLEN_W-1:0] lk_len_o,
    output logic                   lk_perr_o,

    // default set
    output logic [CODE_INDEX_W-1:0] rom_index_o,
    input logic [CODE_W-1:0] rom_code_i,
    input logic [CLEN_W-1:0] rom_len_i,

    // builder writes
    input logic                    wr_valid_i,
    input logic                    wr_half_i,
    input logic [CODE_INDEX_W-1:0] wr_index_i,
    input logic [      CODE_W-1:0] wr_code_i,
    input logic [      CLEN_W-1:0] wr_len_i
);

  // entry layout: parity, code, length
  localparam int unsigned ENTRY_W = 1 + CODE_W + CLEN_W;

  logic [CODE_INDEX_W-1:0] index;
  logic index_valid;
  logic [ENTRY_W-1:0] wr_entry;
  logic [1:0][ENTRY_W-1:0] rd_entry;

  jv_huff_index u_index (
      .table_i (lk_table_i),
      .symbol_i(lk_symbol_i),
      .index_o (index),
      .valid_o (index_valid)
  );

  assign wr_entry = {^{wr_code_i, wr_len_i}, wr_code_i, wr_len_i};

  // the builder writes one half while the other may be current
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic read;
    logic write;

    assign read  = lk_valid_i && !lk_dflt_i && cur_set_i == (half == 0 ? SET_HALF0 : SET_HALF1);
    assign write = wr_valid_i && wr_half_i == 1'(half);

    jv_ram_1p #(
        .DEPTH(CODE_ENTRIES),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (read || write),
        .we_i   (write),
        .addr_i (write ? wr_index_i : index),
        .wdata_i(wr_entry),
        .rdata_o(rd_entry[half])
    );

    `JV_ASSERT_NEVER(read_write_a, read && write)
  end

  // stage 1, entry read
  logic s1_valid_q;
  logic s1_hit_q;
  jv_set_e s1_set_q;
  logic [CODE_INDEX_W-1:0] s1_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= lk_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_valid_i) begin
      s1_hit_q   <= index_valid;
      s1_set_q   <= lk_dflt_i ? SET_DEFAULT : cur_set_i;
      s1_index_q <= index;
    end
  end

  assign rom_index_o = s1_index_q;

  // stage 2, parity check
  logic s2_valid_q;
  logic s2_check_q;
  logic [ENTRY_W-1:0] s2_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_check_q <= s1_hit_q && s1_set_q != SET_DEFAULT;
      if (!s1_hit_q) begin
        s2_entry_q <= '0;
      end else if (s1_set_q == SET_HALF0) begin
        s2_entry_q <= rd_entry[0];
      end else if (s1_set_q == SET_HALF1) begin
        s2_entry_q <= rd_entry[1];
      end else begin
        s2_entry_q <= {1'b0, rom_code_i, rom_len_i};
      end
    end
  end

  assign lk_code_o = s2_entry_q[CLEN_W+:CODE_W];
  assign lk_len_o  = s2_entry_q[CLEN_W-1:0];
  assign lk_perr_o = s2_valid_q && s2_check_q && ^s2_entry_q;

  // checks
  `JV_ASSERT_NEVER(write_current_a, wr_valid_i && cur_set_i == (wr_half_i ? SET_HALF1 : SET_HALF0))
  `JV_ASSERT(wr_index_a, !wr_valid_i || wr_index_i < CODE_INDEX_W'(CODE_ENTRIES))

endmodule

`include "jv_assert.svh"

module jv_huff_dht
  import jv_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input jv_set_e cur_set_i,

    // DHT bytes of the current set
    input  logic                       rd_en_i,
    input  logic [           1:0]      rd_table_i,
    input  logic [           7:0]      rd_index_i,
    output logic [           7:0]      rd_data_o,
    output logic [DHT_TABLES-1:0][7:0] count_o,

    // default set
    output logic [DHT_ADDR_W-1:0] rom_index_o,
    input  logic [           7:0] rom_data_i,

    // builder writes
    input logic            start_i,
    input logic            start_half_i,
    input logic            wr_valid_i,
    input logic            wr_half_i,
    input jv_table_e       wr_table_i,
    input logic      [7:0] wr_index_i,
    input logic      [7:0] wr_data_i
);

  // BITS then HUFFVAL, tables packed one after the other
  localparam logic [DHT_TABLES-1:0][DHT_ADDR_W-1:0] BASE = {
    DHT_ADDR_W'(DHT_BASE_AC_CHROMA),
    DHT_ADDR_W'(DHT_BASE_DC_CHROMA),
    DHT_ADDR_W'(DHT_BASE_AC_LUMA),
    DHT_ADDR_W'(DHT_BASE_DC_LUMA)
  };
  localparam logic [DHT_TABLES-1:0][7:0] SIZE = {
    8'(DHT_AC_BYTES), 8'(DHT_DC_BYTES), 8'(DHT_AC_BYTES), 8'(DHT_DC_BYTES)
  };
  localparam logic [DHT_TABLES-1:0][7:0] DEFAULT_COUNT = {
    8'(AC_SYMS), 8'(DC_SYMS), 8'(AC_SYMS), 8'(DC_SYMS)
  };

  logic [DHT_ADDR_W-1:0] rd_addr;
  logic rd_hit;
  logic [DHT_ADDR_W-1:0] wr_addr;
  logic wr_hit;
  logic [1:0][7:0] rd_entry;

  assign rd_addr = BASE[rd_table_i] + DHT_ADDR_W'(rd_index_i);
  assign rd_hit  = rd_index_i < SIZE[rd_table_i];
  assign wr_addr = BASE[wr_table_i[1:0]] + DHT_ADDR_W'(wr_index_i);
  assign wr_hit  = wr_valid_i && wr_table_i != TBL_SIDE && wr_index_i < SIZE[wr_table_i[1:0]];

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic read;
    logic write;

    assign read  = rd_en_i && rd_hit && cur_set_i == (half == 0 ? SET_HALF0 : SET_HALF1);
    assign write = wr_hit && wr_half_i == 1'(half);

    jv_ram_1p #(
        .DEPTH(DHT_ENTRIES),
        .WIDTH(8)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (read || write),
        .we_i   (write),
        .addr_i (write ? wr_addr : rd_addr),
        .wdata_i(wr_data_i),
        .rdata_o(rd_entry[half])
    );

    `JV_ASSERT_NEVER(read_write_a, read && write)
  end

  // stage 1, byte read
  logic s1_hit_q;
  jv_set_e s1_set_q;
  logic [DHT_ADDR_W-1:0] s1_addr_q;
  logic [7:0] data_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      s1_hit_q  <= rd_hit;
      s1_set_q  <= cur_set_i;
      s1_addr_q <= rd_addr;
    end
  end

  assign rom_index_o = s1_addr_q;

  // stage 2, output
  always_ff @(posedge clk_i) begin
    if (!s1_hit_q) begin
      data_q <= '0;
    end else if (s1_set_q == SET_HALF0) begin
      data_q <= rd_entry[0];
    end else if (s1_set_q == SET_HALF1) begin
      data_q <= rd_entry[1];
    end else begin
      data_q <= rom_data_i;
    end
  end

  assign rd_data_o = data_q;

  // HUFFVAL counts, summed from the BITS bytes as they are written
  logic [1:0][DHT_TABLES-1:0][7:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      if (start_i) begin
        count_q[start_half_i] <= '0;
      end else if (wr_hit && wr_index_i < 8'(DHT_BITS)) begin
        count_q[wr_half_i][wr_table_i[1:0]] <= count_q[wr_half_i][wr_table_i[1:0]] + wr_data_i;
      end
    end
  end

  always_comb begin
    case (cur_set_i)
      SET_HALF0: count_o = count_q[0];
      SET_HALF1: count_o = count_q[1];
      default:   count_o = DEFAULT_COUNT;
    endcase
  end

  // checks
  `JV_ASSERT_NEVER(write_current_a, wr_hit && cur_set_i == (wr_half_i ? SET_HALF1 : SET_HALF0))
  `JV_ASSERT_NEVER(start_write_a, start_i && wr_valid_i)

endmodule

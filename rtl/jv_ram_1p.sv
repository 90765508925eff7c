`include "jv_assert.svh"

module jv_ram_1p
  import jv_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef JV_ASAP7
  localparam bit ASAP7 = 1'b1;
`else
  localparam bit ASAP7 = 1'b0;
`endif
  localparam bit USE_MACRO = ASAP7 && DEPTH * WIDTH > FLOP_BITS;

  localparam int unsigned SHAPE = best_shape(1'b0, DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH = shape_of(1'b0, SHAPE).depth;
  localparam int unsigned TILE_WIDTH = shape_of(1'b0, SHAPE).width;
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned FLOP_DEPTH = USE_MACRO ? 1 : DEPTH;

  // stays a one-word stub when the macros hold the contents
  logic [WIDTH-1:0] mem_q[FLOP_DEPTH]  /* verilator public_flat_rw */;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro
    logic [ROW_W+TILE_AW-1:0] addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic read_q;
    logic [COLUMNS*TILE_WIDTH-1:0] wdata;
    logic [ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] tile_rdata;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] hold_q;

    assign addr  = (ROW_W + TILE_AW)'(addr_i);
    assign row   = addr[ROW_W+TILE_AW-1:TILE_AW];
    assign wdata = (COLUMNS * TILE_WIDTH)'(wdata_i);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_en;

      assign tile_en = en_i && row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_out;

        assign tile_wdata = wdata[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_out;

        case (SHAPE)
          0: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          2: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          5: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          6: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          7: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          9: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          10: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          11: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          12: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          13: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          14: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(addr[TILE_AW-1:0]),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
        endcase
      end
    end

    // the macro output changes on writes, so hold the last read word here
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_q <= row;
      end
      read_q <= en_i && !we_i;
      if (read_q) begin
        hold_q <= rdata;
      end
    end

    assign rdata   = tile_rdata[row_q][WIDTH-1:0];
    assign rdata_o = read_q ? rdata : hold_q;
  end

  // checks
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    `JV_ASSERT_CLK(addr_range_a, !en_i || addr_i <= ADDR_W'(DEPTH - 1), clk_i, 1'b1)
  end

endmodule

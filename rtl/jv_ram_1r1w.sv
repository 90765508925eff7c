`include "jv_assert.svh"

module jv_ram_1r1w
  import jv_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    // macros at any size in the ASAP7 build
    parameter  bit          MACRO  = 1'b0,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

`ifdef JV_ASAP7
  localparam bit ASAP7 = 1'b1;
`else
  localparam bit ASAP7 = 1'b0;
`endif
  localparam bit USE_MACRO = ASAP7 && (MACRO || DEPTH * WIDTH > FLOP_BITS);

  localparam int unsigned SHAPE = best_shape(1'b1, DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH = shape_of(1'b1, SHAPE).depth;
  localparam int unsigned TILE_WIDTH = shape_of(1'b1, SHAPE).width;
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned FLOP_DEPTH = USE_MACRO ? 1 : DEPTH;

  // stays a one-word stub when the macros hold the contents
  logic [WIDTH-1:0] mem_q[FLOP_DEPTH]  /* verilator public_flat_rw */;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macro
    logic [ROW_W+TILE_AW-1:0] wr_addr;
    logic [ROW_W+TILE_AW-1:0] rd_addr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [COLUMNS*TILE_WIDTH-1:0] wr_data;
    logic [ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] tile_rd_data;

    assign wr_addr = (ROW_W + TILE_AW)'(wr_addr_i);
    assign rd_addr = (ROW_W + TILE_AW)'(rd_addr_i);
    assign wr_row  = wr_addr[ROW_W+TILE_AW-1:TILE_AW];
    assign rd_row  = rd_addr[ROW_W+TILE_AW-1:TILE_AW];
    assign wr_data = (COLUMNS * TILE_WIDTH)'(wr_data_i);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_wr_en;
      logic tile_rd_en;

      assign tile_wr_en = wr_en_i && wr_row == ROW_W'(r);
      assign tile_rd_en = rd_en_i && rd_row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_out;

        assign tile_wr_data = wr_data[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_out;

        case (SHAPE)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr[TILE_AW-1:0]),
                .wdata_in (tile_wr_data),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr[TILE_AW-1:0]),
                .rdata_out(tile_out)
            );
          end
          1: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr[TILE_AW-1:0]),
                .wdata_in (tile_wr_data),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr[TILE_AW-1:0]),
                .rdata_out(tile_out)
            );
          end
          2: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr[TILE_AW-1:0]),
                .wdata_in (tile_wr_data),
                .wmask_in ('1),
                .rclk     (clk_i),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr[TILE_AW-1:0]),
                .rdata_out(tile_out)
            );
          end
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = tile_rd_data[rd_row_q][WIDTH-1:0];
  end

  // checks
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    `JV_ASSERT_CLK(wr_addr_range_a, !wr_en_i || wr_addr_i <= ADDR_W'(DEPTH - 1), clk_i, 1'b1)
    `JV_ASSERT_CLK(rd_addr_range_a, !rd_en_i || rd_addr_i <= ADDR_W'(DEPTH - 1), clk_i, 1'b1)
  end

endmodule

`include "jv_assert.svh"

module jv_intra_neighbors
  import jv_pkg::*;
  import jv_intra_pkg::*;
(
    input  logic                      valid_i,
    input  logic          [BLK_W-1:0] block_i,
    input  logic                      mb_top_i,
    input  logic                      mb_left_i,
    input  jv_edge_t                  above_i,
    input  jv_edge_t                  left_i,
    input  logic          [PIX_W-1:0] corner_i,
    input  jv_row_t                   y0_right_i,
    input  jv_row_t                   y0_bottom_i,
    input  jv_row_t                   y1_bottom_i,
    input  jv_row_t                   y2_right_i,
    output jv_neighbors_t             neighbors_o
);

  localparam int unsigned HALF = MB_SIZE / 2;

  // the corner of a chroma block is never used
  always_comb begin
    neighbors_o = '0;
    unique case (block_i)
      3'd0: begin
        neighbors_o.has_above = mb_top_i;
        neighbors_o.has_left = mb_left_i;
        neighbors_o.above = above_i.luma[HALF-1:0];
        neighbors_o.left = left_i.luma[HALF-1:0];
        neighbors_o.corner = corner_i;
      end
      3'd1: begin
        neighbors_o.has_above = mb_top_i;
        neighbors_o.has_left = 1'b1;
        neighbors_o.above = above_i.luma[MB_SIZE-1:HALF];
        neighbors_o.left = y0_right_i;
        neighbors_o.corner = above_i.luma[HALF-1];
      end
      3'd2: begin
        neighbors_o.has_above = 1'b1;
        neighbors_o.has_left = mb_left_i;
        neighbors_o.above = y0_bottom_i;
        neighbors_o.left = left_i.luma[MB_SIZE-1:HALF];
        neighbors_o.corner = left_i.luma[HALF-1];
      end
      3'd3: begin
        neighbors_o.has_above = 1'b1;
        neighbors_o.has_left = 1'b1;
        neighbors_o.above = y1_bottom_i;
        neighbors_o.left = y2_right_i;
        neighbors_o.corner = y0_bottom_i[BLOCK_ROWS-1];
      end
      BLOCK_CB: begin
        neighbors_o.has_above = mb_top_i;
        neighbors_o.has_left = mb_left_i;
        neighbors_o.above = above_i.cb;
        neighbors_o.left = left_i.cb;
      end
      default: begin
        neighbors_o.has_above = mb_top_i;
        neighbors_o.has_left = mb_left_i;
        neighbors_o.above = above_i.cr;
        neighbors_o.left = left_i.cr;
      end
    endcase
  end

  `JV_ASSERT_COMB(block_range_a, !valid_i || block_i <= BLOCK_CR)

endmodule

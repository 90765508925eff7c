package jv_intra_pkg;

  import jv_pkg::*;

  localparam int unsigned BLOCK_ROWS = 8;
  localparam int unsigned ROW_Y_W = 3;
  localparam int unsigned ROW_PAIRS = 4;
  localparam int unsigned PAIR_W = 2;
  localparam int unsigned NUM_MODES = 4;
  localparam int unsigned CHROMA_SIZE = 8;
  localparam int unsigned EDGE_SUM_W = PIX_W + 3;
  localparam int unsigned PAIR_SUM_W = PIX_W + 4;
  localparam int unsigned LINE_DEPTH = MAX_WIDTH / MB_SIZE;
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam logic [BLK_W-1:0] BLOCK_CB = 3'd4;
  localparam logic [BLK_W-1:0] BLOCK_CR = 3'd5;
  localparam logic [PIX_W-1:0] DC_NONE = 8'd128;

  typedef logic [BLOCK_ROWS-1:0][PIX_W-1:0] jv_row_t;

  // one edge of an MB in every plane, its bottom row or its right column
  typedef struct packed {
    logic [CHROMA_SIZE-1:0][PIX_W-1:0] cr;
    logic [CHROMA_SIZE-1:0][PIX_W-1:0] cb;
    logic [MB_SIZE-1:0][PIX_W-1:0]     luma;
  } jv_edge_t;

  // reconstructed samples around one block
  typedef struct packed {
    logic             has_above;
    logic             has_left;
    jv_row_t          above;
    jv_row_t          left;
    logic [PIX_W-1:0] corner;
  } jv_neighbors_t;

  function automatic logic [EDGE_SUM_W-1:0] edge_sum(jv_row_t samples);
    logic [BLOCK_ROWS/2-1:0][  PIX_W:0] pairs;
    logic [BLOCK_ROWS/4-1:0][PIX_W+1:0] quads;
    for (int i = 0; i < BLOCK_ROWS / 2; i++) begin
      pairs[i] = (PIX_W + 1)'(samples[2*i]) + (PIX_W + 1)'(samples[2*i+1]);
    end
    for (int i = 0; i < BLOCK_ROWS / 4; i++) begin
      quads[i] = (PIX_W + 2)'(pairs[2*i]) + (PIX_W + 2)'(pairs[2*i+1]);
    end
    return EDGE_SUM_W'(quads[0]) + EDGE_SUM_W'(quads[1]);
  endfunction

  function automatic logic [PIX_W-1:0] dc_value(logic has_above, logic has_left,
                                                logic [EDGE_SUM_W-1:0] above_sum,
                                                logic [EDGE_SUM_W-1:0] left_sum);
    logic [EDGE_SUM_W:0] both;
    logic [EDGE_SUM_W-1:0] one;
    logic [PIX_W-1:0] dc;
    both = (EDGE_SUM_W + 1)'(above_sum) + (EDGE_SUM_W + 1)'(left_sum) + (EDGE_SUM_W + 1)'(8);
    one  = (has_above ? above_sum : left_sum) + EDGE_SUM_W'(4);
    if (has_above && has_left) begin
      dc = PIX_W'(both >> 4);
    end else if (has_above || has_left) begin
      dc = PIX_W'(one >> 3);
    end else begin
      dc = DC_NONE;
    end
    return dc;
  endfunction

  // clip(P + r, 0, 255) and the gradient clip share this
  function automatic logic [PIX_W-1:0] clip_pixel(logic [INV_W:0] value);
    logic [PIX_W-1:0] pixel;
    if (value[INV_W]) begin
      pixel = '0;
    end else if (|value[INV_W-1:PIX_W]) begin
      pixel = '1;
    end else begin
      pixel = value[PIX_W-1:0];
    end
    return pixel;
  endfunction

endpackage

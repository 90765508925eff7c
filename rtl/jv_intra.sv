`include "jv_assert.svh"

module jv_intra
  import jv_pkg::*;
  import jv_intra_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // the line buffers follow the MB positions and need no frame fields
    input  jv_desc_t                                      desc_i,
    input  logic                                          frame_begin_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          mb_valid_i,
    output logic                                          mb_ready_o,
    input  logic           [      MCU_W-1:0]              mb_x_i,
    input  logic           [      MCU_W-1:0]              mb_y_i,
    input  logic                                          mb_top_i,
    input  logic                                          mb_left_i,
    input  logic                                          src_valid_i,
    input  logic           [PART_BEAT_W-1:0]              src_beat_i,
    input  logic           [     REC_DW-1:0]              src_data_i,
    output logic                                          res_valid_o,
    input  logic                                          res_ready_i,
    output logic           [ BLOCK_ROWS-1:0][RESID_W-1:0] res_row_o,
    output jv_xfm_tag_t                                   res_tag_o,
    output logic                                          mode_valid_o,
    output logic           [            1:0]              mode_block_o,
    output jv_intra_mode_e                                mode_o,
    input  logic                                          inv_valid_i,
    input  logic           [ BLOCK_ROWS-1:0][  INV_W-1:0] inv_row_i,
    input  logic           [    ROW_Y_W-1:0]              inv_y_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // a row is known by its candidate and block, the other fields are the transform's
    input  jv_xfm_tag_t                                   inv_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          rec_valid_o,
    output jv_row_t                                       rec_row_o,
    output logic           [    ROW_Y_W-1:0]              rec_y_o,
    output logic           [      BLK_W-1:0]              rec_block_o,
    output logic                                          done_o,
    input  logic                                          cm_valid_i,
    input  logic           [PART_BEAT_W-1:0]              cm_beat_i,
    input  logic           [     REC_DW-1:0]              cm_data_i
);

  localparam int unsigned HALF_W = REC_DW / 2;
  localparam int unsigned CB_BEAT = LUMA_BEATS;
  localparam int unsigned CR_BEAT = LUMA_BEATS + CHROMA_SIZE / 2;
  localparam logic [ROW_Y_W-1:0] LAST_ROW = 3'd7;
  localparam int unsigned DEP_BLOCKS = 3;

  typedef enum logic [0:0] {
    MB_IDLE,
    MB_BUSY
  } mb_state_e;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_WAIT,
    ENG_SAD,
    ENG_RES
  } engine_e;

  // macroblock state
  mb_state_e mb_state_q;
  mb_state_e mb_state_d;
  logic ready_q;
  logic start;
  logic mb_top_q;
  logic mb_left_q;
  logic intra_done_q;
  logic commit_done_q;
  logic done_q;
  logic written;
  logic finish;

  assign start  = mb_valid_i && mb_ready_o;
  assign finish = mb_state_q == MB_BUSY && intra_done_q && commit_done_q;

  always_comb begin
    mb_state_d = mb_state_q;
    if (start) begin
      mb_state_d = MB_BUSY;
    end else if (finish) begin
      mb_state_d = MB_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mb_state_q <= MB_IDLE;
      ready_q <= 1'b0;
      mb_top_q <= 1'b0;
      mb_left_q <= 1'b0;
      intra_done_q <= 1'b0;
      commit_done_q <= 1'b0;
    end else begin
      mb_state_q <= mb_state_d;
      ready_q <= mb_state_d == MB_IDLE;
      if (start) begin
        mb_top_q  <= mb_top_i;
        mb_left_q <= mb_left_i;
      end
      if (start) begin
        intra_done_q <= 1'b0;
      end else if (done_q) begin
        intra_done_q <= 1'b1;
      end
      if (start) begin
        commit_done_q <= 1'b0;
      end else if (written) begin
        commit_done_q <= 1'b1;
      end
    end
  end

  assign mb_ready_o = ready_q;

  // source beats
  logic [PART_BEATS-1:0] arrived_q;
  logic fill_read;
  logic fill_ready;
  logic [PART_BEAT_W-1:0] fill_beat;
  logic [REC_DW-1:0] fill_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else if (start) begin
      arrived_q <= '0;
    end else if (src_valid_i) begin
      arrived_q[src_beat_i] <= 1'b1;
    end
  end

  jv_ram_1r1w #(
      .DEPTH(PART_BEATS),
      .WIDTH(REC_DW),
      .MACRO(1'b1)
  ) u_source (
      .clk_i    (clk_i),
      .wr_en_i  (src_valid_i),
      .wr_addr_i(src_beat_i),
      .wr_data_i(src_data_i),
      .rd_en_i  (fill_read),
      .rd_addr_i(fill_beat),
      .rd_data_o(fill_data)
  );

  // line buffers
  logic above_ready;
  jv_edge_t above;
  jv_edge_t left;
  logic [PIX_W-1:0] corner;

  jv_intra_line u_line (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .column_i     (mb_x_i[LINE_ADDR_W-1:0]),
      .cm_valid_i   (cm_valid_i),
      .cm_beat_i    (cm_beat_i),
      .cm_data_i    (cm_data_i),
      .above_ready_o(above_ready),
      .above_o      (above),
      .left_o       (left),
      .corner_o     (corner),
      .written_o    (written)
  );

  // edges of the blocks of this MB already reconstructed
  jv_row_t y0_right_q;
  jv_row_t y0_bottom_q;
  jv_row_t y1_bottom_q;
  jv_row_t y2_right_q;
  logic [DEP_BLOCKS-1:0] rec_done_q;

  // block engine
  engine_e engine_q;
  logic [BLK_W-1:0] block_q;
  logic [ROW_Y_W-1:0] row_q;
  logic chroma;
  logic ready_to_load;
  logic load;
  logic emit;
  logic out_free;
  logic sad_done;
  jv_intra_mode_e sad_mode;
  jv_intra_mode_e block_mode;

  assign chroma = block_q >= BLOCK_CB;

  always_comb begin
    unique case (block_q)
      3'd0: ready_to_load = above_ready && fill_ready;
      3'd1: ready_to_load = rec_done_q[0] && fill_ready;
      3'd2: ready_to_load = rec_done_q[0] && fill_ready;
      3'd3: ready_to_load = rec_done_q[1] && rec_done_q[2] && fill_ready;
      default: ready_to_load = above_ready && fill_ready;
    endcase
  end

  assign load = engine_q == ENG_WAIT && ready_to_load;
  assign emit = (engine_q == ENG_RES || (engine_q == ENG_SAD && sad_done)) && out_free;
  assign block_mode = chroma ? IM_DC : sad_mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= ENG_IDLE;
      block_q <= '0;
      row_q <= '0;
    end else begin
      if (start) begin
        engine_q <= ENG_WAIT;
        block_q <= '0;
        row_q <= '0;
      end else begin
        if (load) begin
          engine_q <= chroma ? ENG_RES : ENG_SAD;
          row_q <= '0;
        end else if (engine_q == ENG_SAD && sad_done) begin
          engine_q <= ENG_RES;
        end
        if (emit) begin
          row_q <= row_q + 1'b1;
          if (row_q == LAST_ROW) begin
            engine_q <= block_q == BLOCK_CR ? ENG_IDLE : ENG_WAIT;
            block_q  <= block_q == BLOCK_CR ? block_q : block_q + 1'b1;
          end
        end
      end
    end
  end

  // source rows of the next block, read while the engine still works on the one before
  logic [BLK_W-1:0] fill_block_q;
  logic [ROW_Y_W:0] fill_rows_q;
  logic [ROW_Y_W-1:0] fill_y;
  logic fill_half;
  logic fill_valid_q;
  logic [ROW_Y_W-1:0] fill_y_q;
  logic fill_half_q;
  jv_row_t [BLOCK_ROWS-1:0] fill_source_q;

  assign fill_y = fill_rows_q[ROW_Y_W-1:0];

  always_comb begin
    unique case (fill_block_q)
      3'd0, 3'd1: fill_beat = PART_BEAT_W'(fill_y);
      3'd2, 3'd3: fill_beat = PART_BEAT_W'(BLOCK_ROWS) + PART_BEAT_W'(fill_y);
      BLOCK_CB: fill_beat = PART_BEAT_W'(CB_BEAT) + PART_BEAT_W'(fill_y[ROW_Y_W-1:1]);
      default: fill_beat = PART_BEAT_W'(CR_BEAT) + PART_BEAT_W'(fill_y[ROW_Y_W-1:1]);
    endcase
  end

  assign fill_half = fill_block_q >= BLOCK_CB ? fill_y[0] : fill_block_q[0];
  assign fill_read = mb_state_q == MB_BUSY && fill_rows_q != (ROW_Y_W + 1)'(BLOCK_ROWS) &&
      arrived_q[fill_beat];
  assign fill_ready = fill_rows_q == (ROW_Y_W + 1)'(BLOCK_ROWS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_block_q <= '0;
      fill_rows_q  <= (ROW_Y_W + 1)'(BLOCK_ROWS);
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= fill_read;
      if (start) begin
        fill_block_q <= '0;
        fill_rows_q  <= '0;
      end else if (load && block_q != BLOCK_CR) begin
        fill_block_q <= block_q + 1'b1;
        fill_rows_q  <= '0;
      end else if (fill_read) begin
        fill_rows_q <= fill_rows_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_read) begin
      fill_y_q <= fill_y;
      fill_half_q <= fill_half;
    end
    if (fill_valid_q) begin
      fill_source_q[fill_y_q] <= fill_data[HALF_W*fill_half_q+:HALF_W];
    end
  end

  // neighbors, sums and source rows of the block in the engine
  jv_neighbors_t load_neighbors;
  jv_neighbors_t neighbors_q;
  logic [EDGE_SUM_W-1:0] above_sum_q;
  logic [EDGE_SUM_W-1:0] left_sum_q;
  jv_row_t [BLOCK_ROWS-1:0] block_source_q;
  logic [PIX_W-1:0] dc;

  jv_intra_neighbors u_load_neighbors (
      .valid_i    (load),
      .block_i    (block_q),
      .mb_top_i   (mb_top_q),
      .mb_left_i  (mb_left_q),
      .above_i    (above),
      .left_i     (left),
      .corner_i   (corner),
      .y0_right_i (y0_right_q),
      .y0_bottom_i(y0_bottom_q),
      .y1_bottom_i(y1_bottom_q),
      .y2_right_i (y2_right_q),
      .neighbors_o(load_neighbors)
  );

  always_ff @(posedge clk_i) begin
    if (load) begin
      neighbors_q <= load_neighbors;
      above_sum_q <= edge_sum(load_neighbors.above);
      left_sum_q <= edge_sum(load_neighbors.left);
      block_source_q <= fill_source_q;
      // a load can meet the last row as it leaves the store
      if (fill_valid_q) begin
        block_source_q[BLOCK_ROWS-1] <= fill_data[HALF_W*fill_half_q+:HALF_W];
      end
    end
  end

  assign dc = dc_value(neighbors_q.has_above, neighbors_q.has_left, above_sum_q, left_sum_q);

  // mode decision
  jv_intra_sad u_sad (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (load && !chroma),
      .neighbors_i(neighbors_q),
      .dc_i       (dc),
      .source_i   (block_source_q),
      .done_o     (sad_done),
      .mode_o     (sad_mode)
  );

  assign mode_valid_o = sad_done;
  assign mode_block_o = block_q[1:0];
  assign mode_o = sad_mode;

  // residual rows
  jv_row_t pred_row;
  jv_row_t source_row;
  logic res_valid_q;
  logic [BLOCK_ROWS-1:0][RESID_W-1:0] res_row_q;
  jv_xfm_tag_t res_tag_q;
  jv_intra_mode_e [LUMA_BLOCKS-1:0] mode_store_q;
  logic [MB_BLOCKS-1:0][PIX_W-1:0] dc_store_q;

  jv_intra_pred u_res_pred (
      .valid_i    (emit),
      .mode_i     (block_mode),
      .neighbors_i(neighbors_q),
      .dc_i       (dc),
      .y_i        (row_q),
      .row_o      (pred_row)
  );

  assign source_row = block_source_q[row_q];
  assign out_free   = !res_valid_q || res_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (emit) begin
      res_valid_q <= 1'b1;
    end else if (res_ready_i) begin
      res_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      for (int x = 0; x < BLOCK_ROWS; x++) begin
        res_row_q[x] <= {1'b0, source_row[x]} - {1'b0, pred_row[x]};
      end
      res_tag_q <= '{
          block: block_q,
          chroma: chroma,
          last_block: block_q == BLOCK_CR,
          inverse: 1'b1,
          cand: CAND_INTRA
      };
    end
    if (emit && row_q == '0) begin
      if (!chroma) begin
        mode_store_q[block_q[1:0]] <= block_mode;
      end
      dc_store_q[block_q] <= dc;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_row_o   = res_row_q;
  assign res_tag_o   = res_tag_q;

  // inverse rows
  logic inv_take;
  logic inv_valid_q;
  logic [BLK_W-1:0] inv_block_q;
  logic [ROW_Y_W-1:0] inv_y_q;
  logic [BLOCK_ROWS-1:0][INV_W-1:0] inv_row_q;

  assign inv_take = inv_valid_i && inv_tag_i.cand == CAND_INTRA;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_valid_q <= 1'b0;
    end else begin
      inv_valid_q <= inv_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_take) begin
      inv_block_q <= inv_tag_i.block;
      inv_y_q <= inv_y_i;
      inv_row_q <= inv_row_i;
    end
  end

  // reconstruction
  jv_neighbors_t rec_neighbors;
  jv_intra_mode_e rec_mode;
  jv_row_t rec_pred;
  jv_row_t rec_row;

  jv_intra_neighbors u_rec_neighbors (
      .valid_i    (inv_valid_q),
      .block_i    (inv_block_q),
      .mb_top_i   (mb_top_q),
      .mb_left_i  (mb_left_q),
      .above_i    (above),
      .left_i     (left),
      .corner_i   (corner),
      .y0_right_i (y0_right_q),
      .y0_bottom_i(y0_bottom_q),
      .y1_bottom_i(y1_bottom_q),
      .y2_right_i (y2_right_q),
      .neighbors_o(rec_neighbors)
  );

  assign rec_mode = inv_block_q >= BLOCK_CB ? IM_DC : mode_store_q[inv_block_q[1:0]];

  jv_intra_pred u_rec_pred (
      .valid_i    (inv_valid_q),
      .mode_i     (rec_mode),
      .neighbors_i(rec_neighbors),
      .dc_i       (dc_store_q[inv_block_q]),
      .y_i        (inv_y_q),
      .row_o      (rec_pred)
  );

  always_comb begin
    for (int x = 0; x < BLOCK_ROWS; x++) begin
      rec_row[x] = clip_pixel((INV_W + 1)'(rec_pred[x]) + {inv_row_q[x][INV_W-1], inv_row_q[x]});
    end
  end

  logic rec_valid_q;
  jv_row_t rec_row_q;
  logic [ROW_Y_W-1:0] rec_y_q;
  logic [BLK_W-1:0] rec_block_q;
  logic last_rec;

  assign last_rec = inv_valid_q && inv_y_q == LAST_ROW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_done_q <= '0;
      done_q <= 1'b0;
    end else begin
      rec_valid_q <= inv_valid_q;
      done_q <= rec_valid_q && rec_block_q == BLOCK_CR && rec_y_q == LAST_ROW;
      if (start) begin
        rec_done_q <= '0;
      end else if (last_rec && inv_block_q < BLK_W'(DEP_BLOCKS)) begin
        rec_done_q[2'(inv_block_q)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_valid_q) begin
      rec_row_q <= rec_row;
      rec_y_q <= inv_y_q;
      rec_block_q <= inv_block_q;
      if (inv_block_q == 3'd0) begin
        y0_right_q[inv_y_q] <= rec_row[BLOCK_ROWS-1];
      end
      if (inv_block_q == 3'd2) begin
        y2_right_q[inv_y_q] <= rec_row[BLOCK_ROWS-1];
      end
    end
    if (last_rec && inv_block_q == 3'd0) begin
      y0_bottom_q <= rec_row;
    end
    if (last_rec && inv_block_q == 3'd1) begin
      y1_bottom_q <= rec_row;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_row_o = rec_row_q;
  assign rec_y_o = rec_y_q;
  assign rec_block_o = rec_block_q;
  assign done_o = done_q;

  // checks
  `JV_ASSERT_HS(mb_hs_a, mb_valid_i, mb_ready_o, {mb_x_i, mb_y_i, mb_top_i, mb_left_i})
  `JV_ASSERT_HS(res_hs_a, res_valid_o, res_ready_i, {res_row_o, res_tag_o})
  `JV_ASSERT_NEVER(left_column_a, start && mb_left_i && mb_x_i == '0)
  `JV_ASSERT_NEVER(column_range_a, start && mb_x_i >= MCU_W'(LINE_DEPTH))
  `JV_ASSERT_NEVER(source_idle_a, src_valid_i && mb_state_q != MB_BUSY)
  `JV_ASSERT_NEVER(source_range_a, src_valid_i && src_beat_i >= PART_BEAT_W'(PART_BEATS))
  `JV_ASSERT_NEVER(source_twice_a, src_valid_i && arrived_q[src_beat_i])
  `JV_ASSERT_NEVER(fill_block_a, engine_q == ENG_WAIT && fill_block_q != block_q)
  `JV_ASSERT_NEVER(fill_load_a, load && fill_read)
  `JV_ASSERT_NEVER(commit_early_a, cm_valid_i && (mb_state_q != MB_BUSY || !intra_done_q))
  `JV_ASSERT_NEVER(start_busy_a, start && mb_state_q != MB_IDLE)
  `JV_ASSERT_NEVER(mode_state_a, sad_done && (engine_q != ENG_SAD || chroma))
  `JV_ASSERT(res_ready_a, res_valid_o |-> mb_state_q == MB_BUSY)
  `JV_ASSERT_KNOWN(ready_known_a, mb_ready_o)
  `JV_ASSERT_KNOWN(res_valid_known_a, res_valid_o)
  `JV_ASSERT_KNOWN(mode_valid_known_a, mode_valid_o)
  `JV_ASSERT_KNOWN(rec_valid_known_a, rec_valid_o)
  `JV_ASSERT_KNOWN(done_known_a, done_o)

`ifndef SYNTHESIS
  // the left and corner samples belong to the MB started before, so an MB
  // with a left neighbor follows it in its row
  logic [MCU_W-1:0] last_x_q;
  logic [MCU_W-1:0] last_y_q;
  logic last_valid_q;
  logic [PART_BEAT_W-1:0] commit_beat_q;
  logic [BLK_W-1:0] expect_block_q;
  logic [ROW_Y_W-1:0] expect_y_q;
  logic [BLK_W+ROW_Y_W:0] sent_rows_q;
  logic [BLK_W+ROW_Y_W:0] taken_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_x_q <= '0;
      last_y_q <= '0;
      commit_beat_q <= '0;
      expect_block_q <= '0;
      expect_y_q <= '0;
      sent_rows_q <= '0;
      taken_rows_q <= '0;
    end else begin
      if (start) begin
        last_valid_q <= 1'b1;
        last_x_q <= mb_x_i;
        last_y_q <= mb_y_i;
        commit_beat_q <= '0;
        expect_block_q <= '0;
        expect_y_q <= '0;
        sent_rows_q <= '0;
        taken_rows_q <= '0;
      end else begin
        if (cm_valid_i) begin
          commit_beat_q <= commit_beat_q + 1'b1;
        end
        if (inv_take) begin
          expect_y_q <= expect_y_q + 1'b1;
          if (expect_y_q == LAST_ROW) begin
            expect_block_q <= expect_block_q + 1'b1;
          end
          taken_rows_q <= taken_rows_q + 1'b1;
        end
        if (res_valid_o && res_ready_i) begin
          sent_rows_q <= sent_rows_q + 1'b1;
        end
      end
    end
  end

  `JV_ASSERT_NEVER(
      left_order_a,
      start && mb_left_i && (!last_valid_q || mb_x_i != last_x_q + 1'b1 || mb_y_i != last_y_q))
  `JV_ASSERT_NEVER(commit_order_a, cm_valid_i && cm_beat_i != commit_beat_q)
  `JV_ASSERT_NEVER(inverse_order_a,
                   inv_take && (inv_tag_i.block != expect_block_q || inv_y_i != expect_y_q))
  `JV_ASSERT_NEVER(inverse_early_a, inv_take && taken_rows_q >= sent_rows_q)
`endif

endmodule

`include "jv_assert.svh"

module jv_md_cand
  import jv_pkg::*;
#(
    localparam int unsigned MB_TYPES = 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic                                       fetch_valid_i,
    input  logic        [     BEAT_W-1:0]              fetch_beat_i,
    input  logic                                       in_valid_i,
    input  logic        [     BEAT_W-1:0]              in_beat_i,
    input  logic        [     REC_DW-1:0]              in_data_i,
    input  logic                                       row_read_i,
    input  logic        [      BLK_W-1:0]              row_block_i,
    input  logic        [            2:0]              row_y_i,
    input  logic                                       row_inter_i,
    output logic        [            7:0][RESID_W-1:0] row_o,
    input  logic                                       src_read_i,
    input  logic        [PART_BEAT_W-1:0]              src_beat_i,
    output logic        [     REC_DW-1:0]              src_data_o,
    input  logic                                       inv_valid_i,
    input  logic        [            7:0][  INV_W-1:0] inv_row_i,
    input  logic        [            2:0]              inv_y_i,
    // verilator lint_off UNUSEDSIGNAL
    // a row's block and candidate are enough here
    input  jv_xfm_tag_t                                inv_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       rec_valid_i,
    input  logic        [            7:0][  PIX_W-1:0] rec_row_i,
    input  logic        [            2:0]              rec_y_i,
    input  logic        [      BLK_W-1:0]              rec_block_i,
    input  logic                                       dc_valid_i,
    input  logic        [      BLK_W-1:0]              dc_block_i,
    input  logic signed [     COEF_W-1:0]              dc_i,
    input  logic        [            1:0][    Q_W-1:0] qt_dc_i,
    output logic                                       inter_row_o,
    output logic                                       fallback_done_o,
    output logic        [  MB_BLOCKS-1:0][ COEF_W-1:0] fallback_dc_o,
    output logic        [   MB_TYPES-1:0][  SSD_W-1:0] ssd_o,
    output logic                                       busy_o,
    input  logic                                       out_read_i,
    input  logic        [PART_BEAT_W-1:0]              out_beat_i,
    input  jv_mb_type_e                                out_type_i,
    output logic        [     REC_DW-1:0]              out_data_o
);

  localparam int unsigned G_W = COEF_W + Q_W;
  localparam int unsigned DC_R_W = G_W - 3;
  localparam logic [PIX_W-1:0] MID = 8'd128;

  typedef logic [1:0][7:0][PIX_W-1:0] beat_t;
  typedef logic [7:0][PIX_W-1:0] half_t;

  // beat and half of a block row
  function automatic logic [PART_BEAT_W:0] row_address(logic [BLK_W-1:0] block, logic [2:0] y);
    logic [PART_BEAT_W-1:0] beat;
    logic half;
    if (block < BLK_W'(LUMA_BLOCKS)) begin
      beat = PART_BEAT_W'({block[1], y});
      half = block[0];
    end else begin
      beat = PART_BEAT_W'(LUMA_BEATS) + PART_BEAT_W'(y[2:1]);
      if (block == BLK_W'(MB_BLOCKS - 1)) begin
        beat = beat + PART_BEAT_W'(4);
      end
      half = y[0];
    end
    return {beat, half};
  endfunction

  function automatic logic [PIX_W-1:0] clip(logic signed [INV_W:0] value);
    logic [PIX_W-1:0] sample;
    if (value < 0) begin
      sample = '0;
    end else if (value > $signed((INV_W + 1)'(255))) begin
      sample = '1;
    end else begin
      sample = PIX_W'(value);
    end
    return sample;
  endfunction

  // record samples, one source copy for each reader
  localparam int unsigned SOURCE_READS = 6;
  localparam int unsigned READ_INTRA = 0;
  localparam int unsigned READ_ROW = 1;
  localparam int unsigned READ_SKIP = 2;
  localparam int unsigned READ_INTER = 3;
  localparam int unsigned READ_REC = 4;
  localparam int unsigned READ_WALK = 5;
  localparam int unsigned PRED_READS = 2;
  localparam int unsigned PRED_ROW = 0;
  localparam int unsigned PRED_INTER = 1;
  localparam int unsigned HALF_DW = REC_DW / 2;

  logic [PART_BEAT_W-1:0] in_part_beat;
  logic in_source;
  logic in_pred;
  logic in_coloc;
  logic [SOURCE_READS-1:0] source_rd;
  logic [SOURCE_READS-1:0][PART_BEAT_W-1:0] source_rd_beat;
  beat_t [SOURCE_READS-1:0] source_rd_data;
  logic [PRED_READS-1:0] pred_rd;
  logic [PRED_READS-1:0][PART_BEAT_W-1:0] pred_rd_beat;
  beat_t [PRED_READS-1:0] pred_rd_data;

  always_comb begin
    if (in_beat_i < BEAT_W'(PART_BEATS)) begin
      in_part_beat = PART_BEAT_W'(in_beat_i);
    end else if (in_beat_i < BEAT_W'(2 * PART_BEATS)) begin
      in_part_beat = PART_BEAT_W'(in_beat_i - BEAT_W'(PART_BEATS));
    end else begin
      in_part_beat = PART_BEAT_W'(in_beat_i - BEAT_W'(2 * PART_BEATS));
    end
  end

  assign in_source = in_valid_i && in_beat_i < BEAT_W'(PART_BEATS);
  assign in_pred = in_valid_i && in_beat_i >= BEAT_W'(PART_BEATS) &&
      in_beat_i < BEAT_W'(2 * PART_BEATS);
  assign in_coloc = in_valid_i && in_beat_i >= BEAT_W'(2 * PART_BEATS);

  for (genvar r = 0; r < SOURCE_READS; r++) begin : g_source
    jv_ram_1r1w #(
        .DEPTH(PART_BEATS),
        .WIDTH(REC_DW),
        .MACRO(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (in_source),
        .wr_addr_i(in_part_beat),
        .wr_data_i(in_data_i),
        .rd_en_i  (source_rd[r]),
        .rd_addr_i(source_rd_beat[r]),
        .rd_data_o(source_rd_data[r])
    );
  end

  for (genvar r = 0; r < PRED_READS; r++) begin : g_pred
    jv_ram_1r1w #(
        .DEPTH(PART_BEATS),
        .WIDTH(REC_DW),
        .MACRO(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (in_pred),
        .wr_addr_i(in_part_beat),
        .wr_data_i(in_data_i),
        .rd_en_i  (pred_rd[r]),
        .rd_addr_i(pred_rd_beat[r]),
        .rd_data_o(pred_rd_data[r])
    );
  end

  // source beats to jv_intra
  assign source_rd[READ_INTRA] = src_read_i;
  assign source_rd_beat[READ_INTRA] = src_beat_i;
  assign src_data_o = source_rd_data[READ_INTRA];

  // transform rows
  logic [PART_BEAT_W:0] row_at;
  logic row_half_q;
  logic row_inter_q;
  half_t row_source;
  half_t row_pred;

  assign row_at = row_address(row_block_i, row_y_i);
  assign source_rd[READ_ROW] = row_read_i;
  assign source_rd_beat[READ_ROW] = row_at[PART_BEAT_W:1];
  assign pred_rd[PRED_ROW] = row_read_i && row_inter_i;
  assign pred_rd_beat[PRED_ROW] = row_at[PART_BEAT_W:1];

  always_ff @(posedge clk_i) begin
    if (row_read_i) begin
      row_half_q  <= row_at[0];
      row_inter_q <= row_inter_i;
    end
  end

  assign row_source = source_rd_data[READ_ROW][row_half_q];
  assign row_pred   = pred_rd_data[PRED_ROW][row_half_q];

  always_comb begin
    for (int x = 0; x < 8; x++) begin
      row_o[x] = RESID_W'(row_source[x]) - (row_inter_q ? RESID_W'(row_pred[x]) : RESID_W'(MID));
    end
  end

  // skip distortion, its source beat read while the record read of the co-located beat is out
  logic skip_busy;
  logic fetch_skip;
  logic [REC_DW-1:0] coloc_data;

  assign fetch_skip = fetch_valid_i && fetch_beat_i >= BEAT_W'(2 * PART_BEATS);
  assign source_rd[READ_SKIP] = fetch_skip;
  assign source_rd_beat[READ_SKIP] = PART_BEAT_W'(fetch_beat_i - BEAT_W'(2 * PART_BEATS));

  jv_md_ssd #(
      .SAMPLES(2 * 8)
  ) u_skip_ssd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start_i),
      .valid_i (in_coloc),
      .source_i(source_rd_data[READ_SKIP]),
      .recon_i (in_data_i),
      .sum_o   (ssd_o[MB_SKIP]),
      .busy_o  (skip_busy)
  );

  jv_ram_1r1w #(
      .DEPTH(PART_BEATS),
      .WIDTH(REC_DW),
      .MACRO(1'b1)
  ) u_coloc (
      .clk_i    (clk_i),
      .wr_en_i  (in_coloc),
      .wr_addr_i(in_part_beat),
      .wr_data_i(in_data_i),
      .rd_en_i  (out_read_i && out_type_i == MB_SKIP),
      .rd_addr_i(out_beat_i),
      .rd_data_o(coloc_data)
  );

  // inter reconstruction
  logic inter_valid;
  logic [PART_BEAT_W:0] inv_at;
  logic inter_valid_q;
  logic [PART_BEAT_W:0] inter_at_q;
  logic [7:0][INV_W-1:0] inter_residual_q;
  half_t inter_pred;
  half_t inter_source;
  half_t inter_row;
  logic inter_busy;

  assign inter_valid = inv_valid_i && inv_tag_i.cand == CAND_INTER;
  assign inv_at = row_address(inv_tag_i.block, inv_y_i);
  assign source_rd[READ_INTER] = inter_valid;
  assign source_rd_beat[READ_INTER] = inv_at[PART_BEAT_W:1];
  assign pred_rd[PRED_INTER] = inter_valid;
  assign pred_rd_beat[PRED_INTER] = inv_at[PART_BEAT_W:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inter_valid_q <= 1'b0;
    end else begin
      inter_valid_q <= inter_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inter_valid) begin
      inter_at_q <= inv_at;
      inter_residual_q <= inv_row_i;
    end
  end

  assign inter_pred   = pred_rd_data[PRED_INTER][inter_at_q[0]];
  assign inter_source = source_rd_data[READ_INTER][inter_at_q[0]];

  always_comb begin
    for (int x = 0; x < 8; x++) begin
      inter_row[x] = clip($signed((INV_W + 1)'(inter_pred[x])) + $signed(inter_residual_q[x]));
    end
  end

  jv_md_ssd #(
      .SAMPLES(8)
  ) u_inter_ssd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start_i),
      .valid_i (inter_valid_q),
      .source_i(inter_source),
      .recon_i (inter_row),
      .sum_o   (ssd_o[MB_INTER]),
      .busy_o  (inter_busy)
  );

  assign inter_row_o = inter_valid_q;

  // intra reconstruction, its distortion a cycle behind for the source read
  logic [PART_BEAT_W:0] rec_at;
  logic rec_valid_q;
  logic rec_half_q;
  half_t rec_row_q;
  logic intra_busy;

  assign rec_at = row_address(rec_block_i, rec_y_i);
  assign source_rd[READ_REC] = rec_valid_i;
  assign source_rd_beat[READ_REC] = rec_at[PART_BEAT_W:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_i) begin
      rec_half_q <= rec_at[0];
      rec_row_q  <= rec_row_i;
    end
  end

  jv_md_ssd #(
      .SAMPLES(8)
  ) u_intra_ssd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start_i),
      .valid_i (rec_valid_q),
      .source_i(source_rd_data[READ_REC][rec_half_q]),
      .recon_i (rec_row_q),
      .sum_o   (ssd_o[MB_INTRA]),
      .busy_o  (intra_busy)
  );

  // chosen inter and intra rows, one store for each half of a beat
  logic [1:0][HALF_DW-1:0] inter_data;
  logic [1:0][HALF_DW-1:0] intra_data;

  for (genvar h = 0; h < 2; h++) begin : g_half
    jv_ram_1r1w #(
        .DEPTH(PART_BEATS),
        .WIDTH(HALF_DW),
        .MACRO(1'b1)
    ) u_inter (
        .clk_i    (clk_i),
        .wr_en_i  (inter_valid_q && inter_at_q[0] == 1'(h)),
        .wr_addr_i(inter_at_q[PART_BEAT_W:1]),
        .wr_data_i(inter_row),
        .rd_en_i  (out_read_i && out_type_i == MB_INTER),
        .rd_addr_i(out_beat_i),
        .rd_data_o(inter_data[h])
    );

    jv_ram_1r1w #(
        .DEPTH(PART_BEATS),
        .WIDTH(HALF_DW),
        .MACRO(1'b1)
    ) u_intra (
        .clk_i    (clk_i),
        .wr_en_i  (rec_valid_i && rec_at[0] == 1'(h)),
        .wr_addr_i(rec_at[PART_BEAT_W:1]),
        .wr_data_i(rec_row_i),
        .rd_en_i  (out_read_i && out_type_i == MB_INTRA),
        .rd_addr_i(out_beat_i),
        .rd_data_o(intra_data[h])
    );
  end

  // fallback reconstruction
  logic product_valid_q;
  logic [BLK_W-1:0] product_block_q;
  logic signed [G_W-1:0] product_q;
  logic signed [G_W-1:0] rounded;
  logic signed [DC_R_W-1:0] dc_residual;
  logic [MB_BLOCKS-1:0][COEF_W-1:0] fallback_dc_q;
  logic [MB_BLOCKS-1:0][PIX_W-1:0] fallback_value_q;
  logic walk_q;
  logic [BLK_W-1:0] walk_block_q;
  logic [2:0] walk_y_q;
  logic [PART_BEAT_W:0] walk_at;
  logic walk_valid_q;
  logic walk_last_q;
  logic walk_half_q;
  logic [PIX_W-1:0] walk_value_q;
  logic fallback_busy;
  logic fallback_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= dc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dc_valid_i) begin
      product_block_q <= dc_block_i;
      product_q <= G_W'(dc_i) * $signed({1'b0, qt_dc_i[dc_block_i>=BLK_W'(LUMA_BLOCKS)]});
      fallback_dc_q[dc_block_i] <= dc_i;
    end
  end

  assign rounded = product_q + $signed(G_W'(4));
  assign dc_residual = DC_R_W'(rounded >>> 3);

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      fallback_value_q[product_block_q] <=
          clip((INV_W + 1)'(dc_residual) + $signed((INV_W + 1)'(MID)));
    end
  end

  // one walk at a time suffices, because fallback blocks leave the transform at least eight
  // cycles apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      walk_block_q <= '0;
      walk_y_q <= '0;
      walk_valid_q <= 1'b0;
      walk_last_q <= 1'b0;
      fallback_end_q <= 1'b0;
    end else begin
      walk_valid_q <= walk_q;
      walk_last_q <= walk_q && walk_y_q == 3'd7;
      fallback_end_q <= walk_last_q;
      if (product_valid_q) begin
        walk_q <= 1'b1;
        walk_block_q <= product_block_q;
        walk_y_q <= '0;
      end else if (walk_q) begin
        walk_y_q <= walk_y_q + 1'b1;
        walk_q   <= walk_y_q != 3'd7;
      end
    end
  end

  assign walk_at = row_address(walk_block_q, walk_y_q);
  assign source_rd[READ_WALK] = walk_q;
  assign source_rd_beat[READ_WALK] = walk_at[PART_BEAT_W:1];

  always_ff @(posedge clk_i) begin
    if (walk_q) begin
      walk_half_q  <= walk_at[0];
      walk_value_q <= fallback_value_q[walk_block_q];
    end
  end

  jv_md_ssd #(
      .SAMPLES(8)
  ) u_fallback_ssd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start_i),
      .valid_i (walk_valid_q),
      .source_i(source_rd_data[READ_WALK][walk_half_q]),
      .recon_i ({8{walk_value_q}}),
      .sum_o   (ssd_o[MB_FALLBACK]),
      .busy_o  (fallback_busy)
  );

  assign fallback_done_o = fallback_end_q;
  assign fallback_dc_o = fallback_dc_q;
  assign busy_o = skip_busy || inter_valid_q || inter_busy || intra_busy || fallback_busy ||
      product_valid_q || walk_q || walk_last_q;

  // chosen reconstruction, a cycle after its read
  logic [PART_BEAT_W-1:0] out_beat_q;
  logic [BLK_W-1:0] out_block;
  beat_t out_flat;

  always_ff @(posedge clk_i) begin
    if (out_read_i) begin
      out_beat_q <= out_beat_i;
    end
  end

  always_comb begin
    if (out_beat_q < PART_BEAT_W'(LUMA_BEATS)) begin
      out_block = {1'b0, out_beat_q[3], 1'b0};
      out_flat  = {{8{fallback_value_q[out_block+1'b1]}}, {8{fallback_value_q[out_block]}}};
    end else begin
      out_block = out_beat_q < PART_BEAT_W'(LUMA_BEATS + 4) ? BLK_W'(4) : BLK_W'(5);
      out_flat  = {16{fallback_value_q[out_block]}};
    end
  end

  always_comb begin
    unique case (out_type_i)
      MB_SKIP:  out_data_o = coloc_data;
      MB_INTER: out_data_o = inter_data;
      MB_INTRA: out_data_o = intra_data;
      default:  out_data_o = out_flat;
    endcase
  end

  // checks
  `JV_ASSERT_NEVER(walk_overlap_a, product_valid_q && walk_q && walk_y_q != 3'd7)
  `JV_ASSERT_NEVER(inverse_cand_a, inv_valid_i && inv_tag_i.inverse == 1'b0)
  `JV_ASSERT_NEVER(in_range_a, in_valid_i && in_beat_i >= BEAT_W'(LINK_BEATS))
  `JV_ASSERT(fetch_in_a, fetch_valid_i |=> in_valid_i && in_beat_i == $past(fetch_beat_i))
  `JV_ASSERT(in_fetch_a, in_valid_i |-> $past(fetch_valid_i))

endmodule

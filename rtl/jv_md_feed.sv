`include "jv_assert.svh"

module jv_md_feed
  import jv_pkg::*;
#(
    parameter  int unsigned CREDITS  = 4,
    localparam int unsigned CREDIT_W = $clog2(CREDITS + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  jv_chroma_e                            chroma_i,
    input  logic                                  start_i,
    input  logic                                  start_slot_i,
    output logic                                  busy_o,
    output logic                                  slot_rd_en_o,
    output logic                                  slot_rd_slot_o,
    output logic        [BEAT_W-1:0]              slot_rd_beat_o,
    input  logic        [REC_DW-1:0]              slot_rd_data_i,
    output logic                                  slot_free_o,
    output logic                                  slot_free_id_o,
    output logic                                  xfm_in_valid_o,
    output logic        [       7:0][RESID_W-1:0] xfm_in_row_o,
    output jv_xfm_tag_t                           xfm_in_tag_o,
    input  logic                                  block_done_i
);

  localparam int unsigned ROW_W = 3;
  localparam int unsigned HALF_W = REC_DW / 2;
  localparam logic [ROW_W-1:0] LAST_ROW = 3'd7;
  localparam logic [BEAT_W-1:0] CHROMA_BEATS = BEAT_W'(4);

  // sample beat and half of one block row, an 8-sample-wide plane holds two rows per beat so each
  // of its beats is read twice
  function automatic logic [BEAT_W:0] row_address(jv_chroma_e chroma, logic [BLK_W-1:0] block,
                                                  logic [ROW_W-1:0] row);
    logic wide_luma;
    logic [BEAT_W-1:0] chroma_base;
    logic [BEAT_W-1:0] beat;
    logic half;
    wide_luma   = chroma == CF_420 || chroma == CF_422;
    chroma_base = beats_per_mcu(chroma) - CHROMA_BEATS - CHROMA_BEATS;
    if (!block_is_chroma(chroma, block)) begin
      if (wide_luma) begin
        beat = BEAT_W'({block[1], row});
        half = block[0];
      end else begin
        beat = BEAT_W'(row[2:1]);
        half = row[0];
      end
    end else begin
      beat = chroma_base + BEAT_W'(row[2:1]);
      if (block == blocks_per_mcu(chroma) - 1'b1) begin
        beat = beat + CHROMA_BEATS;
      end
      half = row[0];
    end
    return {beat, half};
  endfunction

  // job state
  logic busy_q;
  logic slot_q;
  logic [BLK_W-1:0] block_q;
  logic [ROW_W-1:0] row_q;
  logic [BLK_W-1:0] last_block;
  logic [CREDIT_W-1:0] outstanding_q;
  logic block_start;
  logic issue;
  logic last_issue;

  assign last_block = blocks_per_mcu(chroma_i) - 1'b1;
  assign block_start = busy_q && row_q == '0;
  assign issue = busy_q && (row_q != '0 || outstanding_q < CREDIT_W'(CREDITS));
  assign last_issue = issue && row_q == LAST_ROW && block_q == last_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      slot_q  <= 1'b0;
      block_q <= '0;
      row_q   <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      slot_q  <= start_slot_i;
      block_q <= '0;
      row_q   <= '0;
    end else if (issue) begin
      row_q <= row_q + 1'b1;
      if (row_q == LAST_ROW) begin
        block_q <= block_q + 1'b1;
      end
      if (last_issue) begin
        busy_q <= 1'b0;
      end
    end
  end

  // block credits, one per count buffer entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if ((issue && block_start) != block_done_i) begin
      outstanding_q <= block_done_i ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
    end
  end

  // sample read
  logic [BEAT_W:0] address;

  assign address = row_address(chroma_i, block_q, row_q);
  assign slot_rd_en_o = issue;
  assign slot_rd_slot_o = slot_q;
  assign slot_rd_beat_o = address[BEAT_W:1];
  assign busy_o = busy_q;

  logic read_valid_q;
  logic read_half_q;
  logic read_last_q;
  logic read_slot_q;
  jv_xfm_tag_t read_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= issue;
      read_last_q  <= last_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_half_q <= address[0];
      read_slot_q <= slot_q;
      read_tag_q <= '{
          block: block_q,
          chroma: block_is_chroma(chroma_i, block_q),
          last_block: block_q == last_block,
          inverse: 1'b0,
          cand: CAND_JPEG
      };
    end
  end

  // row to the transform
  logic row_valid_q;
  logic free_q;
  logic free_id_q;
  logic [7:0][PIX_W-1:0] row_samples;
  logic [7:0][RESID_W-1:0] row_data_q;
  jv_xfm_tag_t row_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      free_q <= 1'b0;
      free_id_q <= 1'b0;
    end else begin
      row_valid_q <= read_valid_q;
      free_q <= read_last_q;
      if (read_last_q) begin
        free_id_q <= read_slot_q;
      end
    end
  end

  assign row_samples = read_half_q ? slot_rd_data_i[REC_DW-1:HALF_W] : slot_rd_data_i[HALF_W-1:0];

  // level shift, p - 128 is the sample with its top bit inverted and sign-extended
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      for (int x = 0; x < 8; x++) begin
        row_data_q[x] <= {
          ~row_samples[x][PIX_W-1], ~row_samples[x][PIX_W-1], row_samples[x][PIX_W-2:0]
        };
      end
      row_tag_q <= read_tag_q;
    end
  end

  assign xfm_in_valid_o = row_valid_q;
  assign xfm_in_row_o = row_data_q;
  assign xfm_in_tag_o = row_tag_q;
  assign slot_free_o = free_q;
  assign slot_free_id_o = free_id_q;

  // checks
  `JV_ASSERT_NEVER(start_busy_a, start_i && busy_q)
  `JV_ASSERT_NEVER(credit_underflow_a, block_done_i && outstanding_q == '0)
  `JV_ASSERT(credit_bound_a, outstanding_q <= CREDIT_W'(CREDITS))
  `JV_ASSERT(beat_range_a, !slot_rd_en_o || slot_rd_beat_o < beats_per_mcu(chroma_i))
  `JV_ASSERT_KNOWN(xfm_valid_known_a, xfm_in_valid_o)

endmodule

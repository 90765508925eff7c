`include "jv_assert.svh"

module jv_pack_out
  import jv_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 16,
    parameter  int unsigned ROOM       = 8,
    parameter  int unsigned ROOM_LINK  = 9,
    localparam int unsigned COUNT_W    = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_i,

    // byte groups
    input  logic                         grp_valid_i,
    input  logic      [  BS_KW-1:0][7:0] grp_data_i,
    input  logic      [COUNT_W-1:0]      grp_count_i,
    input  logic                         grp_last_i,
    input  logic                         grp_eoi_i,
    input  jv_tuser_t                    grp_tuser_i,
    output logic                         room_o,
    output logic                         idle_o,

    // bitstream
    output logic             bs_tvalid_o,
    input  logic             bs_tready_i,
    output logic [BS_DW-1:0] bs_tdata_o,
    output logic [BS_KW-1:0] bs_tkeep_o,
    output logic             bs_tlast_o,
    output logic [BS_UW-1:0] bs_tuser_o,

    // packets that left
    output logic             hdr_left_o,
    output logic             eoi_left_o,
    output logic             slice_bytes_valid_o,
    output logic [CNT_W-1:0] slice_bytes_o
);

  localparam int unsigned HOLD_N = BS_KW - 1;
  localparam int unsigned MERGE_N = BS_KW + HOLD_N;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    jv_tuser_t          tuser;
    logic               eoi;
    logic               last;
    logic [COUNT_W-1:0] bytes;
    logic [BS_KW-1:0]   keep;
    logic [BS_DW-1:0]   data;
  } beat_t;

  // word assembly
  logic [HOLD_N-1:0][7:0] hold_q;
  logic [2:0] fill_q;
  logic flush_q;
  logic flush_eoi_q;
  jv_tuser_t flush_tuser_q;
  logic [MERGE_N-1:0][7:0] merged;
  logic [COUNT_W-1:0] total;
  logic word_valid;
  beat_t word;

  function automatic logic [BS_KW-1:0] keep_mask(logic [COUNT_W-1:0] count);
    return BS_KW'((9'd1 << count) - 9'd1);
  endfunction

  always_comb begin
    for (int i = 0; i < MERGE_N; i++) begin
      if (i < HOLD_N && 3'(i) < fill_q) begin
        merged[i] = hold_q[i];
      end else if (i >= int'(fill_q) && i - int'(fill_q) < BS_KW) begin
        merged[i] = grp_data_i[i-int'(fill_q)];
      end else begin
        merged[i] = '0;
      end
    end
  end

  assign total = COUNT_W'(fill_q) + grp_count_i;

  always_comb begin
    word_valid = 1'b0;
    word = '0;
    word.data = merged[BS_KW-1:0];
    word.tuser = grp_tuser_i;
    if (flush_q) begin
      word_valid = 1'b1;
      word.data  = {8'h00, hold_q};
      word.bytes = COUNT_W'(fill_q);
      word.keep  = keep_mask(COUNT_W'(fill_q));
      word.last  = 1'b1;
      word.eoi   = flush_eoi_q;
      word.tuser = flush_tuser_q;
    end else if (grp_valid_i && total >= COUNT_W'(BS_KW)) begin
      word_valid = 1'b1;
      word.bytes = COUNT_W'(BS_KW);
      word.keep  = '1;
      word.last  = grp_last_i && total == COUNT_W'(BS_KW);
      word.eoi   = grp_eoi_i && total == COUNT_W'(BS_KW);
    end else if (grp_valid_i && grp_last_i) begin
      word_valid = 1'b1;
      word.bytes = total;
      word.keep  = keep_mask(total);
      word.last  = 1'b1;
      word.eoi   = grp_eoi_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else if (flush_q) begin
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else if (grp_valid_i) begin
      if (total >= COUNT_W'(BS_KW)) begin
        fill_q  <= 3'(total - COUNT_W'(BS_KW));
        flush_q <= grp_last_i && total > COUNT_W'(BS_KW);
      end else if (grp_last_i) begin
        fill_q <= '0;
      end else begin
        fill_q <= 3'(total);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!flush_q && grp_valid_i) begin
      if (total >= COUNT_W'(BS_KW)) begin
        hold_q <= merged[MERGE_N-1:BS_KW];
      end else begin
        hold_q <= merged[HOLD_N-1:0];
      end
      flush_eoi_q   <= grp_eoi_i;
      flush_tuser_q <= grp_tuser_i;
    end
  end

  // output queue
  logic fifo_ready;
  logic [FIFO_CNT_W-1:0] fifo_count;
  beat_t head;
  logic pop;

  jv_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (word_valid),
      .in_ready_o (fifo_ready),
      .in_data_i  (word),
      .out_valid_o(bs_tvalid_o),
      .out_ready_i(bs_tready_i),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  // every cycle in flight upstream can push one word, and the link framing adds a cycle
  assign room_o = fifo_count <= FIFO_CNT_W'(FIFO_DEPTH - (link_i ? ROOM_LINK : ROOM));
  assign idle_o = fill_q == '0 && !flush_q && fifo_count == '0;

  assign bs_tdata_o = head.data;
  assign bs_tkeep_o = head.keep;
  assign bs_tlast_o = bs_tvalid_o && head.last;
  assign bs_tuser_o = head.tuser;
  assign pop = bs_tvalid_o && bs_tready_i;

  // packets that left
  logic hdr_left_q;
  logic eoi_left_q;
  logic [CNT_W-1:0] bytes_q;
  logic slice_valid_q;
  logic [CNT_W-1:0] slice_bytes_q;
  logic [CNT_W-1:0] bytes_next;
  logic head_header;
  logic head_slice;

  assign bytes_next  = bytes_q + CNT_W'(head.bytes);
  assign head_header = head.tuser.kind == PKT_JPEG_HEADER || head.tuser.kind == PKT_LINK_HEADER;
  assign head_slice  = head.tuser.kind == PKT_JPEG_SLICE || head.tuser.kind == PKT_LINK_SLICE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_left_q    <= 1'b0;
      eoi_left_q    <= 1'b0;
      bytes_q       <= '0;
      slice_valid_q <= 1'b0;
      slice_bytes_q <= '0;
    end else begin
      hdr_left_q    <= pop && head.last && head_header;
      eoi_left_q    <= pop && head.last && head.eoi;
      slice_valid_q <= pop && head.last && head_slice;
      if (pop && head_slice) begin
        bytes_q <= head.last ? '0 : bytes_next;
        if (head.last) begin
          slice_bytes_q <= bytes_next;
        end
      end
    end
  end

  assign hdr_left_o = hdr_left_q;
  assign eoi_left_o = eoi_left_q;
  assign slice_bytes_valid_o = slice_valid_q;
  assign slice_bytes_o = slice_bytes_q;

  // checks
  `JV_ASSERT(push_room_a, !word_valid || fifo_ready)
  `JV_ASSERT(flush_gap_a, !(flush_q && grp_valid_i))
  `JV_ASSERT(group_count_a, !grp_valid_i || grp_count_i <= COUNT_W'(BS_KW))
  `JV_ASSERT_HS(bs_hs_a, bs_tvalid_o, bs_tready_i, {bs_tdata_o, bs_tkeep_o, bs_tlast_o, bs_tuser_o})
  `JV_ASSERT(keep_a, !bs_tvalid_o || bs_tlast_o || bs_tkeep_o == '1)
  `JV_ASSERT(keep_contiguous_a, !bs_tvalid_o || (bs_tkeep_o & (bs_tkeep_o + 1'b1)) == '0)
  `JV_ASSERT(keep_nonzero_a, !bs_tvalid_o || bs_tkeep_o[0])
  `JV_ASSERT(head_bytes_a, !bs_tvalid_o || 32'(head.bytes) == $countones(bs_tkeep_o))

`ifndef SYNTHESIS
  // no byte lost: bytes taken equal bytes held plus bytes queued plus bytes sent
  logic [47:0] taken_q;
  logic [47:0] queued_q;
  logic [47:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q  <= '0;
      queued_q <= '0;
      sent_q   <= '0;
    end else begin
      if (grp_valid_i) begin
        taken_q <= taken_q + 48'(grp_count_i);
      end
      if (word_valid) begin
        queued_q <= queued_q + 48'($countones(word.keep));
      end
      if (pop) begin
        sent_q <= sent_q + 48'($countones(head.keep));
      end
    end
  end

  `JV_ASSERT(bytes_kept_a, taken_q == queued_q + 48'(fill_q))
  `JV_ASSERT(queue_kept_a, queued_q - sent_q <= 48'(fifo_count) * 48'(BS_KW))
  `JV_ASSERT(queue_empty_a, fifo_count != '0 || queued_q == sent_q)
`endif

endmodule

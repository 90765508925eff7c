`include "jv_assert.svh"

module jv_md_frame
  import jv_pkg::*;
#(
    localparam int unsigned SIDE_USED = int'(SIDE_MVD_BASE) + MVD_W + 2
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared descriptor also carries fields for other units
    input  jv_desc_t                              desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                  frame_begin_i,
    input  logic                                  verdict_valid_i,
    input  logic                                  verdict_reject_i,
    input  logic                                  abort_i,
    output logic      [LEN_LANES-1:0]             len_rd_valid_o,
    output jv_table_e [LEN_LANES-1:0]             len_rd_table_o,
    output logic      [LEN_LANES-1:0][ SYM_W-1:0] len_rd_symbol_o,
    input  logic      [LEN_LANES-1:0][CLEN_W-1:0] len_rd_len_i,
    output logic                                  side_ready_o,
    output logic      [SIDE_USED-1:0][CLEN_W-1:0] side_len_o,
    output logic                                  intra_frame_o,
    output logic                                  frame_buf_o,
    output logic                                  ref_buf_o,
    output logic                                  intra_req_o,
    output logic                                  busy_o
);

  localparam int unsigned SIDE_STEPS = (SIDE_USED + LEN_LANES - 1) / LEN_LANES;
  localparam int unsigned SIDE_STEP_W = $clog2(SIDE_STEPS + LEN_LAT + 1);
  localparam int unsigned SIDE_READ = SIDE_STEPS * LEN_LANES;

  // intra request and reference buffer
  logic link_accept;
  logic intra_req_q;
  logic intra_frame_q;
  logic next_buf_q;
  logic frame_buf_q;
  logic ref_buf_q;
  logic [DIM_W-1:0] last_width_q;
  logic [DIM_W-1:0] last_height_q;

  assign link_accept = verdict_valid_i && !verdict_reject_i && desc_i.mode == MODE_LINK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intra_req_q <= 1'b1;
      intra_frame_q <= 1'b1;
      next_buf_q <= 1'b0;
      frame_buf_q <= 1'b0;
      ref_buf_q <= 1'b0;
      last_width_q <= '0;
      last_height_q <= '0;
    end else begin
      if (link_accept) begin
        intra_frame_q <= intra_req_q || desc_i.width != last_width_q ||
            desc_i.height != last_height_q;
        intra_req_q <= 1'b0;
        frame_buf_q <= next_buf_q;
        ref_buf_q <= next_buf_q;
        next_buf_q <= !next_buf_q;
        last_width_q <= desc_i.width;
        last_height_q <= desc_i.height;
      end
      if (abort_i) begin
        intra_req_q <= 1'b1;
      end
    end
  end

  assign intra_frame_o = intra_frame_q;
  assign frame_buf_o = frame_buf_q;
  assign ref_buf_o = ref_buf_q;
  assign intra_req_o = intra_req_q;

  // side table lengths
  logic side_run_q;
  logic [SIDE_STEP_W-1:0] side_step_q;
  logic side_ready_q;
  logic [SIDE_READ-1:0][CLEN_W-1:0] side_len_q;
  logic [LEN_LANES-1:0] side_rd_valid_q;
  logic [LEN_LANES-1:0][SYM_W-1:0] side_rd_symbol_q;
  logic [SIDE_STEP_W-1:0] side_result;

  assign side_result = side_step_q - SIDE_STEP_W'(LEN_LAT + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_run_q <= 1'b0;
      side_step_q <= '0;
      side_ready_q <= 1'b0;
      side_rd_valid_q <= '0;
    end else begin
      side_rd_valid_q <= side_run_q && side_step_q < SIDE_STEP_W'(SIDE_STEPS) ? '1 : '0;
      if (link_accept) begin
        side_run_q  <= 1'b1;
        side_step_q <= '0;
      end else if (side_run_q) begin
        side_step_q <= side_step_q + 1'b1;
        if (side_step_q == SIDE_STEP_W'(SIDE_STEPS + LEN_LAT)) begin
          side_run_q   <= 1'b0;
          side_ready_q <= 1'b1;
        end
      end
      if (frame_begin_i) begin
        side_ready_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < LEN_LANES; i++) begin
      side_rd_symbol_q[i] <= SYM_W'(side_step_q) * SYM_W'(LEN_LANES) + SYM_W'(i);
    end
    if (side_run_q && side_step_q > SIDE_STEP_W'(LEN_LAT)) begin
      for (int i = 0; i < LEN_LANES; i++) begin
        side_len_q[side_result*LEN_LANES+i] <= len_rd_len_i[i];
      end
    end
  end

  assign side_ready_o    = side_ready_q;
  assign side_len_o      = side_len_q[SIDE_USED-1:0];
  assign busy_o          = side_run_q;
  assign len_rd_valid_o  = side_rd_valid_q;
  assign len_rd_table_o  = '{default: TBL_SIDE};
  assign len_rd_symbol_o = side_rd_symbol_q;

  // checks
  `JV_ASSERT_NEVER(side_restart_a, verdict_valid_i && side_run_q)
  `JV_ASSERT_NEVER(accept_abort_a, verdict_valid_i && abort_i)

endmodule

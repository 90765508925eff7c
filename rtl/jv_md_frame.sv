`include "jv_assert.svh"

module jv_md_frame
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    localparam int unsigned SIDE_USED = int'(SIDE_MVD_BASE) + MVD_W + 2,
    localparam int unsigned SETS = 2
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared descriptor also carries fields for other units
    input  jv_desc_t                                              desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                  frame_begin_i,
    input  logic                                                  verdict_valid_i,
    input  logic                                                  verdict_reject_i,
    input  logic                                                  abort_i,
    input  logic                                                  loss_intra_i,
    output logic      [ LEN_LANES-1:0]                            len_rd_valid_o,
    output logic      [ LEN_LANES-1:0]                            len_rd_dflt_o,
    output jv_table_e [ LEN_LANES-1:0]                            len_rd_table_o,
    output logic      [ LEN_LANES-1:0][    SYM_W-1:0]             len_rd_symbol_o,
    input  logic      [ LEN_LANES-1:0][   CLEN_W-1:0]             len_rd_len_i,
    output logic                                                  side_ready_o,
    output logic      [      SETS-1:0][SIDE_USED-1:0][CLEN_W-1:0] side_len_o,
    output logic      [           1:0][  DC_SYMS-1:0][CLEN_W-1:0] dflt_dc_len_o,
    output logic      [           1:0][   CLEN_W-1:0]             dflt_eob_len_o,
    output logic      [           1:0][   CLEN_W-1:0]             dflt_zrl_len_o,
    output logic      [MCU_BITS_W-1:0]                            dflt_fill_bits_o,
    output logic                                                  intra_frame_o,
    output logic                                                  accept_intra_o,
    output logic                                                  frame_buf_o,
    output logic                                                  ref_buf_o,
    output logic                                                  intra_req_o,
    output logic                                                  busy_o
);

  // read order: side table of the current set, then of the default set, then the default
  // set's dc tables and its eob and zrl codes
  localparam int unsigned SIDE_BASE_DFLT = SIDE_USED;
  localparam int unsigned DC_BASE = 2 * SIDE_USED;
  localparam int unsigned AC_BASE = DC_BASE + 2 * DC_SYMS;
  localparam int unsigned READS = AC_BASE + 4;
  localparam int unsigned READ_STEPS = (READS + LEN_LANES - 1) / LEN_LANES;
  localparam int unsigned STEP_W = $clog2(READ_STEPS + LEN_LAT + 1);
  localparam int unsigned ENTRIES = READ_STEPS * LEN_LANES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned FILL_BLOCK_W = CLEN_W + 1;

  typedef struct packed {
    logic             dflt;
    jv_table_e        table_id;
    logic [SYM_W-1:0] symbol;
  } read_t;

  function automatic read_t read_entry(logic [ENTRY_W-1:0] entry);
    read_t read;
    read = '{dflt: 1'b1, table_id: TBL_SIDE, symbol: '0};
    if (entry < ENTRY_W'(SIDE_BASE_DFLT)) begin
      read.dflt   = 1'b0;
      read.symbol = SYM_W'(entry);
    end else if (entry < ENTRY_W'(DC_BASE)) begin
      read.symbol = SYM_W'(entry - ENTRY_W'(SIDE_BASE_DFLT));
    end else if (entry < ENTRY_W'(DC_BASE + DC_SYMS)) begin
      read.table_id = TBL_DC_LUMA;
      read.symbol   = SYM_W'(entry - ENTRY_W'(DC_BASE));
    end else if (entry < ENTRY_W'(AC_BASE)) begin
      read.table_id = TBL_DC_CHROMA;
      read.symbol   = SYM_W'(entry - ENTRY_W'(DC_BASE + DC_SYMS));
    end else begin
      read.table_id = entry[0] ? TBL_AC_CHROMA : TBL_AC_LUMA;
      read.symbol   = entry[1] ? SYM_ZRL : SYM_EOB;
    end
    return read;
  endfunction

  // intra request and reference buffer
  logic link_accept;
  logic link_abort;
  logic accept_intra;
  logic intra_req_q;
  logic intra_frame_q;
  logic next_buf_q;
  logic frame_buf_q;
  logic ref_buf_q;
  logic [DIM_W-1:0] last_width_q;
  logic [DIM_W-1:0] last_height_q;

  assign link_accept = verdict_valid_i && !verdict_reject_i && desc_i.mode == MODE_LINK;
  assign link_abort = abort_i && desc_i.mode == MODE_LINK;
  assign accept_intra = intra_req_q || desc_i.width != last_width_q ||
      desc_i.height != last_height_q;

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
        intra_frame_q <= accept_intra;
        intra_req_q <= 1'b0;
        frame_buf_q <= next_buf_q;
        ref_buf_q <= next_buf_q;
        next_buf_q <= !next_buf_q;
        last_width_q <= desc_i.width;
        last_height_q <= desc_i.height;
      end
      if (link_abort || loss_intra_i) begin
        intra_req_q <= 1'b1;
      end
    end
  end

  assign intra_frame_o = intra_frame_q;
  assign accept_intra_o = accept_intra;
  assign frame_buf_o = frame_buf_q;
  assign ref_buf_o = ref_buf_q;
  assign intra_req_o = intra_req_q;

  // code lengths read once per accepted link frame
  logic side_run_q;
  logic [STEP_W-1:0] side_step_q;
  logic side_ready_q;
  logic [ENTRIES-1:0][CLEN_W-1:0] len_q;
  logic [LEN_LANES-1:0] rd_valid_q;
  read_t [LEN_LANES-1:0] rd_q;
  logic [STEP_W-1:0] result_step;

  assign result_step = side_step_q - STEP_W'(LEN_LAT + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_run_q   <= 1'b0;
      side_step_q  <= '0;
      side_ready_q <= 1'b0;
      rd_valid_q   <= '0;
    end else begin
      rd_valid_q <= side_run_q && side_step_q < STEP_W'(READ_STEPS) ? '1 : '0;
      if (link_accept) begin
        side_run_q  <= 1'b1;
        side_step_q <= '0;
      end else if (side_run_q) begin
        side_step_q <= side_step_q + 1'b1;
        if (side_step_q == STEP_W'(READ_STEPS + LEN_LAT)) begin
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
      rd_q[i] <= read_entry(ENTRY_W'(side_step_q) * ENTRY_W'(LEN_LANES) + ENTRY_W'(i));
    end
    if (side_run_q && side_step_q > STEP_W'(LEN_LAT)) begin
      for (int i = 0; i < LEN_LANES; i++) begin
        len_q[ENTRY_W'(result_step)*ENTRY_W'(LEN_LANES)+ENTRY_W'(i)] <= len_rd_len_i[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LEN_LANES; i++) begin
      len_rd_dflt_o[i]   = rd_q[i].dflt;
      len_rd_table_o[i]  = rd_q[i].table_id;
      len_rd_symbol_o[i] = rd_q[i].symbol;
    end
  end

  assign len_rd_valid_o = rd_valid_q;

  // lengths by set and table
  logic [1:0][FILL_BLOCK_W-1:0] fill_block;

  always_comb begin
    for (int s = 0; s < SIDE_USED; s++) begin
      side_len_o[0][s] = len_q[s];
      side_len_o[1][s] = len_q[SIDE_BASE_DFLT+s];
    end
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < DC_SYMS; c++) begin
        dflt_dc_len_o[t][c] = len_q[DC_BASE+t*DC_SYMS+c];
      end
      dflt_eob_len_o[t] = len_q[AC_BASE+t];
      dflt_zrl_len_o[t] = len_q[AC_BASE+2+t];
      fill_block[t] = FILL_BLOCK_W'(dflt_dc_len_o[t][0]) + FILL_BLOCK_W'(dflt_eob_len_o[t]);
    end
  end

  assign dflt_fill_bits_o = MCU_BITS_W'({fill_block[0], 2'b00}) + MCU_BITS_W'({fill_block[1], 1'b0});

  assign side_ready_o = side_ready_q;
  assign busy_o = side_run_q;

  // checks
  `JV_ASSERT_NEVER(side_restart_a, verdict_valid_i && side_run_q)
  `JV_ASSERT_NEVER(accept_abort_a, verdict_valid_i && abort_i)
  `JV_ASSERT_NEVER(accept_loss_a, verdict_valid_i && loss_intra_i)

endmodule

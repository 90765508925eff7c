`include "jv_assert.svh"

module jv_sym
  import jv_pkg::*;
  import jv_sym_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared descriptor also carries fields for other units
    input  jv_desc_t                             desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 frame_begin_i,
    input  logic                                 cs_wr_en_i,
    input  logic                                 cs_wr_slot_i,
    input  logic         [BLK_W-1:0]             cs_wr_block_i,
    input  logic         [      2:0]             cs_wr_u_i,
    input  logic         [      7:0][COEF_W-1:0] cs_wr_col_i,
    output logic         [      1:0]             cs_free_o,
    input  logic                                 cs_commit_valid_i,
    output logic                                 cs_commit_ready_o,
    input  jv_mcu_info_t                         cs_commit_i,
    output logic                                 sym_valid_o,
    input  logic                                 sym_ready_i,
    output jv_sym_t                              sym_o,
    output logic         [MCU_W-1:0]             sym_row_o,
    output logic                                 sym_dflt_o,
    output logic                                 hist_valid_o,
    input  logic                                 hist_ready_i,
    output jv_table_e                            hist_table_o,
    output logic         [SYM_W-1:0]             hist_symbol_o,
    output logic                                 hist_frame_end_o,
    output logic                                 sym_le1_o
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned SLOT_WORDS = MAX_BLOCKS * 8;
  localparam int unsigned SLOT_WIDTH = 8 * COEF_W;
  localparam int unsigned ADDR_W = BLK_W + 3;
  localparam int unsigned PENDING_W = 3;

  // slot ownership, a slot is busy from its commit until the reader is done with it
  logic [SLOTS-1:0] free_q;
  jv_mcu_info_t info_q[SLOTS];
  logic commit_slot_q;
  logic load_slot_q;
  logic commit;
  logic commit_drop;
  logic slot_commit;
  logic drop_ready;
  logic load_done;

  // a dropped MB takes no slot and goes straight to the reader
  assign commit_drop = cs_commit_i.kind == MCU_DROP;
  assign cs_commit_ready_o = commit_drop ? drop_ready : free_q[commit_slot_q];
  assign commit = cs_commit_valid_i && cs_commit_ready_o;
  assign slot_commit = commit && !commit_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      commit_slot_q <= 1'b0;
      load_slot_q <= 1'b0;
    end else begin
      if (slot_commit) begin
        free_q[commit_slot_q] <= 1'b0;
        commit_slot_q <= !commit_slot_q;
      end
      if (load_done) begin
        free_q[load_slot_q] <= 1'b1;
        load_slot_q <= !load_slot_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_commit) begin
      info_q[commit_slot_q] <= cs_commit_i;
    end
  end

  assign cs_free_o = free_q;

  // coefficient slots, one column of a block per word
  logic read_en;
  logic [ADDR_W-1:0] read_addr;
  logic [SLOTS-1:0][SLOT_WIDTH-1:0] slot_data;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic write;
    logic read;

    assign write = cs_wr_en_i && cs_wr_slot_i == 1'(s);
    assign read  = read_en && load_slot_q == 1'(s);

    jv_ram_1p #(
        .DEPTH(SLOT_WORDS),
        .WIDTH(SLOT_WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (write || read),
        .we_i   (write),
        .addr_i (write ? {cs_wr_block_i, cs_wr_u_i} : read_addr),
        .wdata_i(cs_wr_col_i),
        .rdata_o(slot_data[s])
    );

    `JV_ASSERT_NEVER(port_conflict_a, write && read)
  end

  // slot reader, a link frame is always in the 4:2:0 block order
  logic link;
  jv_chroma_e chroma;
  logic [1:0] entry_full;
  logic wr_valid;
  logic wr_entry;
  logic [2:0] wr_u;
  logic [7:0][SIZE_W-1:0] wr_size;
  logic [7:0][VALUE_W-1:0] wr_bits;
  logic wr_meta;
  jv_block_meta_t wr_meta_data;
  logic wr_done;

  assign link   = desc_i.mode == MODE_LINK;
  assign chroma = link ? CF_420 : desc_i.chroma;

  jv_sym_load u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chroma_i      (chroma),
      .link_i        (link),
      .mcu_valid_i   (!free_q[load_slot_q]),
      .mcu_i         (info_q[load_slot_q]),
      .mcu_done_o    (load_done),
      .drop_valid_i  (cs_commit_valid_i && commit_drop),
      .drop_i        (cs_commit_i),
      .drop_ready_o  (drop_ready),
      .rd_en_o       (read_en),
      .rd_addr_o     (read_addr),
      .rd_data_i     (slot_data[load_slot_q]),
      .entry_full_i  (entry_full),
      .wr_valid_o    (wr_valid),
      .wr_entry_o    (wr_entry),
      .wr_u_o        (wr_u),
      .wr_size_o     (wr_size),
      .wr_bits_o     (wr_bits),
      .wr_meta_o     (wr_meta),
      .wr_meta_data_o(wr_meta_data),
      .wr_done_o     (wr_done)
  );

  // symbol scan
  logic mcu_end;

  jv_sym_scan u_scan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (wr_valid),
      .wr_entry_i      (wr_entry),
      .wr_u_i          (wr_u),
      .wr_size_i       (wr_size),
      .wr_bits_i       (wr_bits),
      .wr_meta_i       (wr_meta),
      .wr_meta_data_i  (wr_meta_data),
      .wr_done_i       (wr_done),
      .entry_full_o    (entry_full),
      .sym_valid_o     (sym_valid_o),
      .sym_ready_i     (sym_ready_i),
      .sym_o           (sym_o),
      .sym_row_o       (sym_row_o),
      .sym_dflt_o      (sym_dflt_o),
      .hist_valid_o    (hist_valid_o),
      .hist_ready_i    (hist_ready_i),
      .hist_table_o    (hist_table_o),
      .hist_symbol_o   (hist_symbol_o),
      .hist_frame_end_o(hist_frame_end_o),
      .mcu_end_o       (mcu_end)
  );

  // committed mcus not yet fully emitted
  logic [PENDING_W-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (commit != mcu_end) begin
      pending_q <= commit ? pending_q + 1'b1 : pending_q - 1'b1;
    end
  end

  assign sym_le1_o = pending_q <= PENDING_W'(1);

  // checks
  `JV_ASSERT_HS(commit_hs_a, cs_commit_valid_i, cs_commit_ready_o, cs_commit_i)
  `JV_ASSERT_NEVER(write_busy_a, cs_wr_en_i && !free_q[cs_wr_slot_i])
  `JV_ASSERT_NEVER(commit_order_a,
                   cs_commit_valid_i && !commit_drop && cs_commit_i.slot != commit_slot_q)
  `JV_ASSERT_NEVER(commit_busy_a, slot_commit && !free_q[cs_commit_i.slot])
  `JV_ASSERT_NEVER(pending_underflow_a, mcu_end && pending_q == '0 && !commit)
  `JV_ASSERT(pending_bound_a, pending_q <= PENDING_W'(5))
  `JV_ASSERT_NEVER(begin_busy_a, frame_begin_i && pending_q != '0)
  `JV_ASSERT_KNOWN(sym_valid_known_a, sym_valid_o)
  `JV_ASSERT_KNOWN(free_known_a, cs_free_o)

endmodule

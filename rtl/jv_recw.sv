`include "jv_assert.svh"

module jv_recw
  import jv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // only the reference fields of the shared descriptor are read here
    input jv_desc_t desc_i,
    // verilator lint_on UNUSEDSIGNAL

    // reconstruction slots
    input  logic                             rs_wr_en_i,
    input  logic                             rs_wr_slot_i,
    input  logic           [PART_BEAT_W-1:0] rs_wr_beat_i,
    input  logic           [     REC_DW-1:0] rs_wr_data_i,
    output logic           [            1:0] rs_free_o,
    input  logic                             rs_commit_valid_i,
    output logic                             rs_commit_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // the end of a frame needs no action here
    input  jv_recon_info_t                   rs_commit_i,
    // verilator lint_on UNUSEDSIGNAL

    // write master
    output logic                   axi_awvalid_o,
    input  logic                   axi_awready_i,
    output logic [    AXI_IDW-1:0] axi_awid_o,
    output logic [     AXI_AW-1:0] axi_awaddr_o,
    output logic [  AXI_LEN_W-1:0] axi_awlen_o,
    output logic [ AXI_SIZE_W-1:0] axi_awsize_o,
    output logic [AXI_BURST_W-1:0] axi_awburst_o,
    output logic [AXI_CACHE_W-1:0] axi_awcache_o,
    output logic [ AXI_PROT_W-1:0] axi_awprot_o,
    output logic                   axi_wvalid_o,
    input  logic                   axi_wready_i,
    output logic [     AXI_DW-1:0] axi_wdata_o,
    output logic [   AXI_DW/8-1:0] axi_wstrb_o,
    output logic                   axi_wlast_o,
    input  logic                   axi_bvalid_i,
    output logic                   axi_bready_o,
    // verilator lint_off UNUSEDSIGNAL
    // every burst uses ID 0
    input  logic [    AXI_IDW-1:0] axi_bid_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ AXI_RESP_W-1:0] axi_bresp_i,

    output logic     idle_o,
    output logic     ev_axi_err_o,
    output jv_rows_t lost_o
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned RAM_DEPTH = SLOTS * PART_BEATS;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned LUMA_UNIT_W = AXI_AW - LUMA_TILE_SHIFT;
  localparam int unsigned CHROMA_UNIT_W = AXI_AW - CHROMA_TILE_SHIFT;
  localparam int unsigned BEAT_QUEUE_DEPTH = 3;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_QUEUE_DEPTH + 1);
  localparam int unsigned BEAT_SUM_W = BEAT_COUNT_W + 1;
  localparam int unsigned JOB_COUNT_W = $clog2(SLOTS + 1);
  localparam logic [AXI_LEN_W-1:0] LUMA_LEN = AXI_LEN_W'(LUMA_BEATS - 1);
  localparam logic [AXI_LEN_W-1:0] CHROMA_LEN = AXI_LEN_W'(CHROMA_TILE_BEATS - 1);

  typedef struct packed {
    logic             buffer;
    logic [MCU_W-1:0] mb_x;
    logic [MCU_W-1:0] mb_y;
  } job_t;

  // tile addresses in units of their own size
  typedef struct packed {
    logic [MCU_W-1:0]         mb_y;
    logic [LUMA_UNIT_W-1:0]   luma;
    logic [CHROMA_UNIT_W-1:0] chroma;
  } tile_t;

  typedef struct packed {
    logic              slot_end;
    logic              last;
    logic [AXI_DW-1:0] data;
  } beat_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // slot ownership, a slot is busy from its commit to its last data beat
  logic [SLOTS-1:0] busy_q;
  logic [SLOTS-1:0] busy_d;
  logic commit_slot_q;
  logic free_slot_q;
  logic commit;
  logic slot_done;

  assign rs_commit_ready_o = active_q && !busy_q[commit_slot_q];
  assign commit = rs_commit_valid_i && rs_commit_ready_o;
  assign rs_free_o = ~busy_q;

  always_comb begin
    busy_d = busy_q;
    if (commit) begin
      busy_d[commit_slot_q] = 1'b1;
    end
    if (slot_done) begin
      busy_d[free_slot_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      commit_slot_q <= 1'b0;
      free_slot_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      if (commit) begin
        commit_slot_q <= !commit_slot_q;
      end
      if (slot_done) begin
        free_slot_q <= !free_slot_q;
      end
    end
  end

  // slot storage
  logic ram_rd_en;
  logic [RAM_AW-1:0] ram_wr_addr;
  logic [RAM_AW-1:0] ram_rd_addr;
  logic [REC_DW-1:0] ram_rd_data;

  function automatic logic [RAM_AW-1:0] slot_addr(logic upper, logic [PART_BEAT_W-1:0] index);
    logic [RAM_AW-1:0] addr;
    addr = RAM_AW'(index);
    if (upper) begin
      addr = addr + RAM_AW'(PART_BEATS);
    end
    return addr;
  endfunction

  assign ram_wr_addr = slot_addr(rs_wr_slot_i, rs_wr_beat_i);

  jv_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(REC_DW)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (rs_wr_en_i),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(rs_wr_data_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data)
  );

  // committed jobs
  job_t job_in;
  job_t job;
  logic job_valid;
  logic job_pop;
  logic job_ready;
  logic [JOB_COUNT_W-1:0] job_count;

  assign job_in.buffer = rs_commit_i.buffer;
  assign job_in.mb_x   = rs_commit_i.mb_x;
  assign job_in.mb_y   = rs_commit_i.mb_y;

  jv_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(SLOTS)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (commit),
      .in_ready_o (job_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (job_count)
  );

  // tile addresses, y times the stride by shift and add over the bits of y
  logic calc_run_q;
  logic [MCU_W-1:0] calc_rows_q;
  logic [CHROMA_UNIT_W-1:0] calc_step_q;
  logic [CHROMA_UNIT_W-1:0] calc_acc_q;
  logic [LUMA_UNIT_W-1:0] calc_base_q;
  logic [CHROMA_UNIT_W-1:0] calc_chroma_q;
  logic [MCU_W-1:0] calc_y_q;
  logic [LUMA_UNIT_W-1:0] job_base;
  logic calc_done;
  tile_t tile_in;

  assign job_pop   = job_valid && !calc_run_q;
  assign job_base  = job.buffer ? desc_i.ref_base1 : desc_i.ref_base0;
  assign calc_done = calc_run_q && calc_rows_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_run_q  <= 1'b0;
      calc_rows_q <= '0;
    end else if (job_pop) begin
      calc_run_q  <= 1'b1;
      calc_rows_q <= job.mb_y;
    end else if (calc_done) begin
      calc_run_q <= 1'b0;
    end else if (calc_run_q) begin
      calc_rows_q <= calc_rows_q >> 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_pop) begin
      calc_step_q <= CHROMA_UNIT_W'(desc_i.ref_stride);
      calc_acc_q <= CHROMA_UNIT_W'(job.mb_x);
      calc_base_q <= job_base;
      calc_chroma_q <= {job_base, 1'b0} + CHROMA_UNIT_W'(desc_i.ref_chroma);
      calc_y_q <= job.mb_y;
    end else if (calc_run_q && !calc_done) begin
      calc_step_q <= calc_step_q << 1;
      if (calc_rows_q[0]) begin
        calc_acc_q <= calc_acc_q + calc_step_q;
      end
    end
  end

  assign tile_in.mb_y   = calc_y_q;
  assign tile_in.luma   = calc_base_q + calc_acc_q[LUMA_UNIT_W-1:0];
  assign tile_in.chroma = calc_chroma_q + calc_acc_q;

  // tiles waiting for their bursts
  tile_t tile;
  logic tile_valid;
  logic tile_ready;
  logic tile_pop;
  logic [JOB_COUNT_W-1:0] tile_count;

  jv_fifo #(
      .WIDTH($bits(tile_t)),
      .DEPTH(SLOTS)
  ) u_tiles (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (calc_done),
      .in_ready_o (tile_ready),
      .in_data_i  (tile_in),
      .out_valid_o(tile_valid),
      .out_ready_i(tile_pop),
      .out_data_o (tile),
      .count_o    (tile_count)
  );

  // write address, luma then chroma burst of each tile
  logic aw_valid_q;
  logic aw_chroma_q;
  logic [AXI_AW-1:0] aw_addr_q;
  logic next_chroma_q;
  logic [OUT_W-1:0] outstanding_q;
  logic aw_load;
  logic b_fire;
  logic b_counted;

  // a burst counts as outstanding from the cycle it is presented, so the limit
  // also covers the one still waiting for AWREADY
  assign aw_load = tile_valid && (!aw_valid_q || axi_awready_i) &&
      outstanding_q < OUT_W'(MAX_OUTSTANDING);
  assign tile_pop = aw_load && next_chroma_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_chroma_q <= 1'b0;
      next_chroma_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_chroma_q <= next_chroma_q;
        next_chroma_q <= !next_chroma_q;
      end else if (axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_load && !b_counted) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (b_counted && !aw_load) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      if (next_chroma_q) begin
        aw_addr_q <= {tile.chroma, {CHROMA_TILE_SHIFT{1'b0}}};
      end else begin
        aw_addr_q <= {tile.luma, {LUMA_TILE_SHIFT{1'b0}}};
      end
    end
  end

  assign axi_awvalid_o = aw_valid_q;
  assign axi_awid_o = '0;
  assign axi_awaddr_o = aw_addr_q;
  assign axi_awlen_o = aw_chroma_q ? CHROMA_LEN : LUMA_LEN;
  assign axi_awsize_o = AXI_SIZE_BEAT;
  assign axi_awburst_o = AXI_BURST_INCR;
  assign axi_awcache_o = '0;
  assign axi_awprot_o = '0;

  // slot reads, only for bursts already presented on AW
  logic [OUT_W-1:0] credit_q;
  logic fetch_slot_q;
  logic [PART_BEAT_W-1:0] fetch_beat_q;
  logic fetch_q;
  logic fetch_last_q;
  logic fetch_end_q;
  logic fetch;
  logic fetch_last;
  logic fetch_end;
  logic [BEAT_COUNT_W-1:0] beat_count;

  assign fetch = credit_q != '0 &&
      BEAT_SUM_W'(beat_count) + BEAT_SUM_W'(fetch_q) < BEAT_SUM_W'(BEAT_QUEUE_DEPTH);
  assign fetch_end = fetch_beat_q == PART_BEAT_W'(PART_BEATS - 1);
  assign fetch_last = fetch_end || fetch_beat_q == PART_BEAT_W'(LUMA_BEATS - 1);
  assign ram_rd_en = fetch;
  assign ram_rd_addr = slot_addr(fetch_slot_q, fetch_beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      fetch_slot_q <= 1'b0;
      fetch_beat_q <= '0;
      fetch_q <= 1'b0;
      fetch_last_q <= 1'b0;
      fetch_end_q <= 1'b0;
    end else begin
      if (aw_load && !(fetch && fetch_last)) begin
        credit_q <= credit_q + 1'b1;
      end else if (!aw_load && fetch && fetch_last) begin
        credit_q <= credit_q - 1'b1;
      end
      if (fetch) begin
        fetch_beat_q <= fetch_end ? '0 : fetch_beat_q + 1'b1;
        if (fetch_end) begin
          fetch_slot_q <= !fetch_slot_q;
        end
      end
      fetch_q <= fetch;
      fetch_last_q <= fetch && fetch_last;
      fetch_end_q <= fetch && fetch_end;
    end
  end

  // write data
  beat_t beat_in;
  beat_t beat;
  logic  beat_ready;
  logic  w_fire;

  assign beat_in.slot_end = fetch_end_q;
  assign beat_in.last = fetch_last_q;
  assign beat_in.data = ram_rd_data;

  jv_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_QUEUE_DEPTH)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fetch_q),
      .in_ready_o (beat_ready),
      .in_data_i  (beat_in),
      .out_valid_o(axi_wvalid_o),
      .out_ready_i(axi_wready_i),
      .out_data_o (beat),
      .count_o    (beat_count)
  );

  assign axi_wdata_o = beat.data;
  assign axi_wstrb_o = '1;
  assign axi_wlast_o = axi_wvalid_o && beat.last;
  assign w_fire = axi_wvalid_o && axi_wready_i;
  assign slot_done = w_fire && beat.slot_end;

  // write responses
  assign axi_bready_o = active_q;
  assign b_fire = axi_bvalid_i && axi_bready_o;
  assign b_counted = b_fire && outstanding_q != '0;
  assign ev_axi_err_o = b_fire && axi_bresp_i != AXI_RESP_OKAY;
  assign idle_o = busy_q == '0 && outstanding_q == '0;

  // tile row of each presented burst, answered in order
  logic row_ready;
  logic row_valid;
  logic [MCU_W-1:0] row;
  logic [OUT_W-1:0] row_count;
  jv_rows_t lost_q;

  jv_fifo #(
      .WIDTH(MCU_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_load),
      .in_ready_o (row_ready),
      .in_data_i  (tile.mb_y),
      .out_valid_o(row_valid),
      .out_ready_i(b_counted),
      .out_data_o (row),
      .count_o    (row_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      lost_q.valid <= b_counted && axi_bresp_i != AXI_RESP_OKAY;
      if (b_counted) begin
        lost_q.first <= row;
        lost_q.last  <= row;
      end
    end
  end

  assign lost_o = lost_q;

  // checks
  `JV_ASSERT_HS(commit_hs_a, rs_commit_valid_i, rs_commit_ready_o, rs_commit_i)
  `JV_ASSERT_NEVER(commit_order_a, rs_commit_valid_i && rs_commit_i.slot != commit_slot_q)
  `JV_ASSERT_NEVER(write_busy_a, rs_wr_en_i && busy_q[rs_wr_slot_i])
  `JV_ASSERT_NEVER(write_beat_a, rs_wr_en_i && rs_wr_beat_i >= PART_BEAT_W'(PART_BEATS))
  `JV_ASSERT_NEVER(read_write_a, ram_rd_en && rs_wr_en_i && ram_rd_addr == ram_wr_addr)
  `JV_ASSERT_NEVER(job_full_a, commit && !job_ready)
  `JV_ASSERT_NEVER(tile_full_a, calc_done && !tile_ready)
  `JV_ASSERT_NEVER(beat_full_a, fetch_q && !beat_ready)
  `JV_ASSERT(jobs_in_slots_a,
             3'(job_count) + 3'(tile_count) + 3'(calc_run_q) <= 3'(busy_q[0]) + 3'(busy_q[1]))
  `JV_ASSERT(outstanding_bound_a, outstanding_q <= OUT_W'(MAX_OUTSTANDING))
  `JV_ASSERT(credit_bound_a, credit_q <= outstanding_q)
  `JV_ASSERT(row_count_a, row_count == outstanding_q)
  `JV_ASSERT_NEVER(row_full_a, aw_load && !row_ready)
  `JV_ASSERT_NEVER(row_empty_a, b_counted && !row_valid)
  `JV_ASSERT_NEVER(fetch_free_a, fetch && !busy_q[fetch_slot_q])
  `JV_ASSERT_HS(aw_hs_a, axi_awvalid_o, axi_awready_i, {axi_awaddr_o, axi_awlen_o})
  `JV_ASSERT_HS(w_hs_a, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wlast_o})
  `JV_ASSERT_HS(b_hs_a, axi_bvalid_i, axi_bready_o, axi_bresp_i)
  `JV_ASSERT_KNOWN(aw_valid_known_a, axi_awvalid_o)
  `JV_ASSERT_KNOWN(w_valid_known_a, {axi_wvalid_o, axi_wlast_o})
  `JV_ASSERT_KNOWN(free_known_a, {rs_free_o, rs_commit_ready_o, idle_o})
  `JV_COVER(outstanding_full_c, outstanding_q == OUT_W'(MAX_OUTSTANDING) && tile_valid)
  `JV_COVER(data_before_address_c, axi_wvalid_o && axi_awvalid_o && !axi_awready_i)

endmodule

// port names without direction suffixes, as the cocotbext bus classes expect them
module jv_recw_unit_tb
  import jv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [            31:0] ref_base0,
    input logic [            31:0] ref_base1,
    input logic [REF_STRIDE_W-1:0] ref_stride,
    input logic [REF_CHROMA_W-1:0] ref_chroma,

    input  logic                   rs_wr_en,
    input  logic                   rs_wr_slot,
    input  logic [PART_BEAT_W-1:0] rs_wr_beat,
    input  logic [     REC_DW-1:0] rs_wr_data,
    output logic [            1:0] rs_free,
    input  logic                   rs_commit_valid,
    output logic                   rs_commit_ready,
    input  logic                   rs_commit_slot,
    input  logic                   rs_commit_buffer,
    input  logic [      MCU_W-1:0] rs_commit_mb_x,
    input  logic [      MCU_W-1:0] rs_commit_mb_y,
    input  logic                   rs_commit_last,

    output logic                axi_awvalid,
    input  logic                axi_awready,
    output logic [ AXI_IDW-1:0] axi_awid,
    output logic [  AXI_AW-1:0] axi_awaddr,
    output logic [         7:0] axi_awlen,
    output logic [         2:0] axi_awsize,
    output logic [         1:0] axi_awburst,
    output logic [         3:0] axi_awcache,
    output logic [         2:0] axi_awprot,
    output logic                axi_wvalid,
    input  logic                axi_wready,
    output logic [  AXI_DW-1:0] axi_wdata,
    output logic [AXI_DW/8-1:0] axi_wstrb,
    output logic                axi_wlast,
    input  logic                axi_bvalid,
    output logic                axi_bready,
    input  logic [ AXI_IDW-1:0] axi_bid,
    input  logic [         1:0] axi_bresp,

    output logic             idle,
    output logic             ev_axi_err,
    output logic             lost_valid,
    output logic [MCU_W-1:0] lost_first,
    output logic [MCU_W-1:0] lost_last
);

  // the other descriptor fields are not read by the unit
  jv_desc_t desc;
  jv_recon_info_t commit_info;
  jv_rows_t lost;

  always_comb begin
    desc = '0;
    desc.ref_base0 = ref_base0;
    desc.ref_base1 = ref_base1;
    desc.ref_stride = ref_stride;
    desc.ref_chroma = ref_chroma;
  end

  assign commit_info.slot = rs_commit_slot;
  assign commit_info.buffer = rs_commit_buffer;
  assign commit_info.mb_x = rs_commit_mb_x;
  assign commit_info.mb_y = rs_commit_mb_y;
  assign commit_info.last_in_frame = rs_commit_last;

  jv_recw u_recw (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .desc_i           (desc),
      .rs_wr_en_i       (rs_wr_en),
      .rs_wr_slot_i     (rs_wr_slot),
      .rs_wr_beat_i     (rs_wr_beat),
      .rs_wr_data_i     (rs_wr_data),
      .rs_free_o        (rs_free),
      .rs_commit_valid_i(rs_commit_valid),
      .rs_commit_ready_o(rs_commit_ready),
      .rs_commit_i      (commit_info),
      .axi_awvalid_o    (axi_awvalid),
      .axi_awready_i    (axi_awready),
      .axi_awid_o       (axi_awid),
      .axi_awaddr_o     (axi_awaddr),
      .axi_awlen_o      (axi_awlen),
      .axi_awsize_o     (axi_awsize),
      .axi_awburst_o    (axi_awburst),
      .axi_awcache_o    (axi_awcache),
      .axi_awprot_o     (axi_awprot),
      .axi_wvalid_o     (axi_wvalid),
      .axi_wready_i     (axi_wready),
      .axi_wdata_o      (axi_wdata),
      .axi_wstrb_o      (axi_wstrb),
      .axi_wlast_o      (axi_wlast),
      .axi_bvalid_i     (axi_bvalid),
      .axi_bready_o     (axi_bready),
      .axi_bid_i        (axi_bid),
      .axi_bresp_i      (axi_bresp),
      .idle_o           (idle),
      .ev_axi_err_o     (ev_axi_err),
      .lost_o           (lost)
  );

  assign lost_valid = lost.valid;
  assign lost_first = lost.first;
  assign lost_last  = lost.last;

endmodule

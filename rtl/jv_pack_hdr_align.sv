`include "jv_assert.svh"

module jv_pack_hdr_align
  import jv_pkg::*;
  import jv_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // header step, with its table read issued in the same cycle
    input logic                 issue_i,
    input jv_hdr_source_e       source_i,
    input logic           [7:0] byte_i,
    input logic                 last_i,

    // a quantization entry returns one cycle and a table byte two cycles after its read
    input logic [Q_W-1:0] qt_data_i,
    input logic [    7:0] table_data_i,

    // bytes in step order, and the cycle in which table_data_i is taken
    output logic       valid_o,
    output logic [7:0] byte_o,
    output logic       last_o,
    output logic       table_taken_o
);

  logic h1_valid_q;
  jv_hdr_source_e h1_source_q;
  logic [7:0] h1_byte_q;
  logic h1_last_q;
  logic h2_valid_q;
  logic h2_table_q;
  logic [7:0] h2_byte_q;
  logic h2_last_q;
  logic out_valid_q;
  logic [7:0] out_byte_q;
  logic out_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h1_valid_q  <= 1'b0;
      h2_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      h1_valid_q  <= issue_i;
      h2_valid_q  <= h1_valid_q;
      out_valid_q <= h2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      h1_source_q <= source_i;
      h1_byte_q   <= byte_i;
      h1_last_q   <= last_i;
    end
    if (h1_valid_q) begin
      h2_table_q <= h1_source_q == HDR_TABLE;
      h2_byte_q  <= h1_source_q == HDR_QT ? qt_data_i : h1_byte_q;
      h2_last_q  <= h1_last_q;
    end
    if (h2_valid_q) begin
      out_byte_q <= h2_table_q ? table_data_i : h2_byte_q;
      out_last_q <= h2_last_q;
    end
  end

  assign valid_o = out_valid_q;
  assign byte_o = out_byte_q;
  assign last_o = out_last_q;
  assign table_taken_o = h2_valid_q && h2_table_q;

  // checks
  `JV_ASSERT(source_a, !issue_i || source_i inside {HDR_CONST, HDR_QT, HDR_TABLE})

endmodule

`include "jv_assert.svh"

module jv_xfm_col
  import jv_pkg::*;
#(
    parameter int unsigned META_W = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic [META_W-1:0]              meta_i,
    input  logic [       7:0][DCT_R_W-1:0] data_i,
    output logic                           valid_o,
    output logic [META_W-1:0]              meta_o,
    output logic [       7:0][DCT_F_W-1:0] data_o
);

  localparam int unsigned SHIFT = 20;

  // column pass
  logic pass_valid;
  logic [META_W-1:0] pass_meta;
  logic [7:0][DCT_F_W-1:0] pass_data;

  jv_xfm_row #(
      .IN_W  (DCT_R_W),
      .OUT_W (DCT_F_W),
      .SHIFT (SHIFT),
      .META_W(META_W)
  ) u_pass (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .meta_i (meta_i),
      .data_i (data_i),
      .valid_o(pass_valid),
      .meta_o (pass_meta),
      .data_o (pass_data)
  );

  // output register
  // at the column widths the final sum, rounding and shift of jv_xfm_row take most of the
  // cycle, so they end in a register here rather than in the logic behind the port
  logic valid_q;
  logic [META_W-1:0] meta_q;
  logic [7:0][DCT_F_W-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= pass_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid) begin
      meta_q <= pass_meta;
      data_q <= pass_data;
    end
  end

  assign valid_o = valid_q;
  assign meta_o  = meta_q;
  assign data_o  = data_q;

  // checks
  `JV_ASSERT_KNOWN(valid_known_a, valid_o)

endmodule

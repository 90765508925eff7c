`include "jv_assert.svh"

module jv_md_ssd
  import jv_pkg::*;
#(
    parameter  int unsigned SAMPLES = 8,
    localparam int unsigned SQ_W    = 2 * PIX_W,
    localparam int unsigned ROW_W   = SQ_W + $clog2(SAMPLES)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          valid_i,
    input  logic [SAMPLES-1:0][PIX_W-1:0] source_i,
    input  logic [SAMPLES-1:0][PIX_W-1:0] recon_i,
    output logic [  SSD_W-1:0]            sum_o,
    output logic                          busy_o
);

  // distances, then squares
  logic distance_valid_q;
  logic [SAMPLES-1:0][PIX_W-1:0] distance_q;
  logic square_valid_q;
  logic [SAMPLES-1:0][SQ_W-1:0] square_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_valid_q <= 1'b0;
      square_valid_q   <= 1'b0;
    end else begin
      distance_valid_q <= valid_i;
      square_valid_q   <= distance_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int i = 0; i < SAMPLES; i++) begin
        distance_q[i] <= source_i[i] > recon_i[i] ? source_i[i] - recon_i[i]
            : recon_i[i] - source_i[i];
      end
    end
    if (distance_valid_q) begin
      for (int i = 0; i < SAMPLES; i++) begin
        square_q[i] <= SQ_W'(distance_q[i]) * SQ_W'(distance_q[i]);
      end
    end
  end

  // row sum
  logic row_valid_q;
  logic [ROW_W-1:0] row_q;
  logic [ROW_W-1:0] row_sum;

  always_comb begin
    row_sum = '0;
    for (int i = 0; i < SAMPLES; i++) begin
      row_sum = row_sum + ROW_W'(square_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid_q) begin
      row_q <= row_sum;
    end
  end

  // accumulation
  logic [SSD_W-1:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (clear_i) begin
      sum_q <= '0;
    end else if (row_valid_q) begin
      sum_q <= sum_q + SSD_W'(row_q);
    end
  end

  assign sum_o  = sum_q;
  assign busy_o = valid_i || distance_valid_q || square_valid_q || row_valid_q;

  // checks
  `JV_ASSERT_NEVER(clear_busy_a, clear_i && (distance_valid_q || square_valid_q || row_valid_q))

endmodule

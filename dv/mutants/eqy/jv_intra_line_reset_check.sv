module jv_intra_line_reset_check (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       start_i,
    input logic       above_ready_i,
    input logic [1:0] engine_i
);

  localparam logic [1:0] ENGINE_IDLE = 2'd0;

  // the flag as M026 builds it, reset to one
  logic read_q;
  logic above_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      above_ready_q <= 1'b1;
    end else begin
      read_q <= start_i;
      if (start_i) begin
        above_ready_q <= 1'b0;
      end else if (read_q) begin
        above_ready_q <= 1'b1;
      end
    end
  end

  // reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // the flag is read only by the block engine outside idle
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assert (engine_i == ENGINE_IDLE || above_ready_q == above_ready_i);
    end
  end

endmodule

bind jv_intra jv_intra_line_reset_check u_reset_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start),
    .above_ready_i(above_ready),
    .engine_i     (engine_q)
);

`include "jv_assert.svh"

module jv_regs_div
  import jv_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [  Q_W-1:0] divisor_i,
    output logic             busy_o,
    output logic             last_o,
    output logic [RCP_W-1:0] quotient_o
);

  localparam int unsigned COUNT_W = $clog2(RCP_W + 1);
  localparam logic [RCP_W-1:0] ONE = RCP_W'(1) << RCP_SHIFT;

  logic [COUNT_W-1:0] count_q;
  logic [Q_W-1:0] divisor_q;
  logic [Q_W-1:0] remainder_q;
  logic [RCP_W-1:0] shift_q;
  logic [Q_W:0] partial;
  logic [Q_W+1:0] difference;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= COUNT_W'(RCP_W);
    end else if (busy_o) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign busy_o = count_q != '0;
  assign last_o = count_q == COUNT_W'(1);

  // restoring step, quotient bits enter shift_q as the dividend leaves it
  assign partial = {remainder_q, shift_q[RCP_W-1]};
  assign difference = {1'b0, partial} - {2'b00, divisor_q};

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      divisor_q <= divisor_i;
      remainder_q <= '0;
      shift_q <= ONE + RCP_W'(divisor_i >> 1);
    end else if (busy_o) begin
      if (difference[Q_W+1]) begin
        remainder_q <= partial[Q_W-1:0];
        shift_q <= {shift_q[RCP_W-2:0], 1'b0};
      end else begin
        remainder_q <= difference[Q_W-1:0];
        shift_q <= {shift_q[RCP_W-2:0], 1'b1};
      end
    end
  end

  assign quotient_o = shift_q;

  // checks
  `JV_ASSERT_NEVER(start_busy_a, start_i && busy_o)
  `JV_ASSERT_NEVER(zero_divisor_a, start_i && divisor_i == '0)
  `JV_ASSERT(remainder_bound_a, busy_o |-> remainder_q < divisor_q)

endmodule

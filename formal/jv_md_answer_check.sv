`include "jv_assert.svh"
`include "jv_check.svh"

module jv_md_answer_check #(
    parameter int unsigned LATENCY = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic request_i,
    input logic skip_expected_i,
    input logic inter_expected_i,
    input logic result_valid_i,
    input logic skip_ok_i,
    input logic inter_ok_i
);

  // the expectations belong to the request of the cycle before
  logic request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
    end else begin
      request_q <= request_i;
    end
  end

  // expectation carried to the answer
  logic answer_due;
  logic answer_skip;
  logic answer_inter;

  if (LATENCY > 1) begin : g_delay
    logic [LATENCY-2:0] due_q;
    logic [LATENCY-2:0] skip_q;
    logic [LATENCY-2:0] inter_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_q <= '0;
      end else begin
        due_q[0] <= request_q;
        for (int k = 1; k < LATENCY - 1; k++) begin
          due_q[k] <= due_q[k-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      skip_q[0]  <= skip_expected_i;
      inter_q[0] <= inter_expected_i;
      for (int k = 1; k < LATENCY - 1; k++) begin
        skip_q[k]  <= skip_q[k-1];
        inter_q[k] <= inter_q[k-1];
      end
    end

    assign answer_due   = due_q[LATENCY-2];
    assign answer_skip  = skip_q[LATENCY-2];
    assign answer_inter = inter_q[LATENCY-2];
  end else begin : g_direct
    assign answer_due   = request_q;
    assign answer_skip  = skip_expected_i;
    assign answer_inter = inter_expected_i;
  end

  // one answer per request, in order
  `JV_CHECK(answer_count_a, result_valid_i == answer_due)

  // exact checks
  `JV_CHECK(skip_exact_a, !result_valid_i || skip_ok_i == answer_skip)
  `JV_CHECK(inter_exact_a, !result_valid_i || inter_ok_i == answer_inter)

  // the same as concurrent properties over the request, in simulation
`ifndef FORMAL
  `JV_ASSERT(answer_latency_a, request_i |-> ##LATENCY result_valid_i)
  if (LATENCY > 1) begin : g_sequence
    `JV_ASSERT(skip_latency_a,
               request_q |-> ##(LATENCY-1) skip_ok_i == $past(skip_expected_i, LATENCY - 1))
    `JV_ASSERT(inter_latency_a,
               request_q |-> ##(LATENCY-1) inter_ok_i == $past(inter_expected_i, LATENCY - 1))
  end
`endif

endmodule

`undef JV_CHECK

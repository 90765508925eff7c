`include "jv_assert.svh"

module jv_huff_build_stream #(
    parameter int unsigned DATA_W = 8,
    parameter int unsigned ADDR_W = 8
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [  ADDR_W:0] count_i,
    output logic              rd_en_o,
    output logic [ADDR_W-1:0] rd_addr_o,
    input  logic [DATA_W-1:0] rd_data_i,
    output logic              head_valid_o,
    output logic [DATA_W-1:0] head_o,
    input  logic              pop_i
);

  // three entries cover the read latency without looking at pop_i
  localparam int unsigned DEPTH = 3;

  logic [DEPTH-1:0][DATA_W-1:0] queue_q;
  logic [1:0] fill_q;
  logic inflight_q;
  logic [ADDR_W:0] left_q;
  logic [ADDR_W-1:0] addr_q;
  logic issue;
  logic arrive;
  logic pop;
  logic [1:0] fill_after_pop;

  assign issue = !start_i && left_q != '0 && {1'b0, fill_q} + {2'b0, inflight_q} < 3'(DEPTH);
  assign arrive = inflight_q && !start_i;
  assign pop = pop_i && head_valid_o;
  assign fill_after_pop = fill_q - {1'b0, pop};

  assign rd_en_o = issue;
  assign rd_addr_o = addr_q;
  assign head_valid_o = fill_q != '0;
  assign head_o = queue_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      inflight_q <= 1'b0;
      left_q <= '0;
      addr_q <= '0;
    end else if (start_i) begin
      fill_q <= '0;
      inflight_q <= 1'b0;
      left_q <= count_i;
      addr_q <= '0;
    end else begin
      fill_q <= fill_after_pop + {1'b0, arrive};
      inflight_q <= issue;
      if (issue) begin
        left_q <= left_q - 1'b1;
        addr_q <= addr_q + 1'b1;
      end
    end
  end

  // queue shifts on pop, the returning word lands behind the survivors
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (arrive && 2'(i) == fill_after_pop) begin
        queue_q[i] <= rd_data_i;
      end else if (pop && i < DEPTH - 1) begin
        queue_q[i] <= queue_q[i+1];
      end
    end
  end

  `JV_ASSERT(stream_fill_a, {1'b0, fill_q} + {2'b0, inflight_q} <= 3'(DEPTH))
  `JV_ASSERT_NEVER(stream_pop_empty_a, pop_i && !head_valid_o)

endmodule

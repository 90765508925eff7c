`include "jv_assert.svh"

module jv_huff_build_canon
  import jv_pkg::*;
#(
    localparam int unsigned NUM_LISTS = 16,
    localparam int unsigned BASE_W = CODE_W + 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  logic        [NUM_LISTS-1:0][ SYM_W-1:0] bits_i,
    output logic                                    done_o,
    output logic        [NUM_LISTS-1:0][CODE_W-1:0] first_o,
    output logic        [NUM_LISTS-1:0][ SYM_W-1:0] count_o,
    output logic signed [NUM_LISTS-1:0][BASE_W-1:0] base_o
);

  localparam int unsigned K_W = $clog2(NUM_LISTS);

  logic busy_q;
  logic [K_W-1:0] k_q;
  logic [BASE_W-1:0] first_run_q;
  logic [SYM_W-1:0] count_run_q;
  logic [BASE_W-1:0] first_next;
  logic [NUM_LISTS-1:0][CODE_W-1:0] first_q;
  logic [NUM_LISTS-1:0][SYM_W-1:0] count_q;
  logic signed [NUM_LISTS-1:0][BASE_W-1:0] base_q;

  // C(k) = (C(k-1) + N(k-1)) << 1, base(k) = running count - C(k)
  assign first_next = (first_run_q + BASE_W'(bits_i[k_q])) << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      k_q <= '0;
      first_run_q <= '0;
      count_run_q <= '0;
      first_q <= '0;
      count_q <= '0;
      base_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      k_q <= '0;
      first_run_q <= '0;
      count_run_q <= '0;
    end else if (busy_q) begin
      first_q[k_q] <= first_run_q[CODE_W-1:0];
      count_q[k_q] <= count_run_q;
      base_q[k_q] <= BASE_W'(count_run_q) - first_run_q;
      first_run_q <= first_next;
      count_run_q <= count_run_q + bits_i[k_q];
      k_q <= k_q + 1'b1;
      busy_q <= k_q != K_W'(NUM_LISTS - 1);
    end
  end

  assign done_o  = busy_q && k_q == K_W'(NUM_LISTS - 1);
  assign first_o = first_q;
  assign count_o = count_q;
  assign base_o  = base_q;

  // the codes of each length fit in that length
  `JV_ASSERT_NEVER(
      canon_overfull_a,
      busy_q && first_run_q + BASE_W'(bits_i[k_q]) > BASE_W'(1) << ((K_W + 1)'(k_q) + 1'b1))

endmodule

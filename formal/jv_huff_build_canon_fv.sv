`include "jv_assert.svh"
`include "jv_fv.svh"

module jv_huff_build_canon_fv
  import jv_pkg::*;
#(
    localparam int unsigned NUM_LISTS = 16,
    localparam int unsigned BASE_W = CODE_W + 1,
    localparam int unsigned WIDE_W = CODE_W + 4,
    localparam int unsigned MAX_LEAVES = AC_SYMS + 1,
    // BITS leaves out the pseudo-symbol, whose code keeps at least one 16-bit slot free
    parameter int unsigned KRAFT_MAX = (1 << CODE_W) - 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            start_i,
    input logic [NUM_LISTS-1:0][SYM_W-1:0] bits_i
);

  logic                                    done;
  logic        [NUM_LISTS-1:0][CODE_W-1:0] first;
  logic        [NUM_LISTS-1:0][ SYM_W-1:0] count;
  logic signed [NUM_LISTS-1:0][BASE_W-1:0] base;

  jv_huff_build_canon u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .bits_i (bits_i),
      .done_o (done),
      .first_o(first),
      .count_o(count),
      .base_o (base)
  );

  // one build at a time, BITS held from start to done
  logic                            running_q;
  logic                            finished_q;
  logic [NUM_LISTS-1:0][SYM_W-1:0] bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      finished_q <= 1'b0;
    end else begin
      finished_q <= done;
      if (start_i) begin
        running_q <= 1'b1;
      end else if (done) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bits_q <= bits_i;
    end
  end

  // leaves and Kraft sum in units of 2^-16
  logic [WIDE_W-1:0] leaves;
  logic [WIDE_W+8:0] kraft;

  always_comb begin
    leaves = '0;
    kraft  = '0;
    for (int k = 0; k < NUM_LISTS; k++) begin
      leaves = leaves + WIDE_W'(bits_i[k]);
      kraft  = kraft + ((WIDE_W + 9)'(bits_i[k]) << (NUM_LISTS - 1 - k));
    end
  end

  // reference first codes from BITS, wide enough never to wrap
  logic [NUM_LISTS-1:0][WIDE_W-1:0] first_ref;
  logic [NUM_LISTS-1:0][WIDE_W-1:0] count_ref;

  logic [WIDE_W-1:0] first_run;
  logic [WIDE_W-1:0] count_run;

  always_comb begin
    first_run = '0;
    count_run = '0;
    for (int k = 0; k < NUM_LISTS; k++) begin
      first_ref[k] = first_run;
      count_ref[k] = count_run;
      first_run = (first_run + WIDE_W'(bits_q[k])) << 1;
      count_run = count_run + WIDE_W'(bits_q[k]);
    end
  end

  // codes of length k+1 run from first[k] to first[k] + BITS[k] - 1
  logic chain_ok;
  logic fit_ok;
  logic base_ok;

  always_comb begin
    chain_ok = 1'b1;
    fit_ok   = 1'b1;
    base_ok  = 1'b1;
    for (int k = 0; k < NUM_LISTS; k++) begin
      if (k > 0) begin
        chain_ok = chain_ok &&
            WIDE_W'(first[k]) == (WIDE_W'(first[k-1]) + WIDE_W'(bits_q[k-1])) << 1;
      end
      fit_ok = fit_ok && WIDE_W'(first[k]) + WIDE_W'(bits_q[k]) <= (WIDE_W'(1) << (k + 1));
      base_ok = base_ok && WIDE_W'(count[k]) == count_ref[k] &&
          base[k] == BASE_W'(count_ref[k]) - BASE_W'(first_ref[k]);
    end
  end

  // legal environment
`ifdef FORMAL
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end
`endif

  `JV_FV_ASSUME(start_idle_m, !(start_i && running_q))
  `JV_FV_ASSUME(bits_held_m, !running_q || start_i || bits_i == bits_q)
  `JV_FV_ASSUME(leaves_m, !start_i || leaves <= WIDE_W'(MAX_LEAVES))
  `JV_FV_ASSUME(kraft_m, !start_i || kraft <= (WIDE_W + 9)'(KRAFT_MAX))

  // C(k) = (C(k-1) + N(k-1)) << 1 with no wrap
  `JV_ASSERT(canon_chain_a, !finished_q || chain_ok)

  // the last code of each length fits in that length
  `JV_ASSERT(canon_fit_a, !finished_q || fit_ok)

  // counts and bases follow the first codes
  `JV_ASSERT(canon_base_a, !finished_q || base_ok)

endmodule

`include "jv_assert.svh"

module jv_fifo
  import jv_ram_pkg::*;
#(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    output logic [COUNT_W-1:0] count_o
);

  // a queue over the flop limit sits in a RAM behind a small output queue
  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_BITS;
  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned LAST = DEPTH - 1;

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign in_ready_o = count_q != COUNT_W'(DEPTH);
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  if (!USE_RAM) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH]  /* verilator public_flat_rw */;
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= wr_ptr_q == PTR_W'(LAST) ? '0 : wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= rd_ptr_q == PTR_W'(LAST) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end

    assign out_valid_o = count_q != '0;
    assign out_data_o  = mem_q[rd_ptr_q];

  end else begin : g_ram
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;
    logic [COUNT_W-1:0] stored_q;
    logic fetch;
    logic fetch_q;
    logic [WIDTH-1:0] rd_data;

    // output queue, three entries so that a registered fetch decision keeps
    // one word per cycle flowing through the RAM's read latency
    localparam int unsigned QUEUE_DEPTH = 3;
    logic [QUEUE_DEPTH-1:0][WIDTH-1:0] queue_q;
    logic [1:0] queue_count_q;
    logic [1:0] queue_head_q;
    logic [1:0] queue_tail_q;
    logic queue_push;

    assign fetch = stored_q != '0 && 3'(queue_count_q) + 3'(fetch_q) < 3'(QUEUE_DEPTH);
    assign queue_push = fetch_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        stored_q <= '0;
        fetch_q <= 1'b0;
        queue_count_q <= '0;
        queue_head_q <= '0;
        queue_tail_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= wr_ptr_q == PTR_W'(LAST) ? '0 : wr_ptr_q + 1'b1;
        end
        if (fetch) begin
          rd_ptr_q <= rd_ptr_q == PTR_W'(LAST) ? '0 : rd_ptr_q + 1'b1;
        end
        if (push != fetch) begin
          stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
        end
        fetch_q <= fetch;
        if (queue_push != pop) begin
          queue_count_q <= queue_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
        end
        if (queue_push) begin
          queue_tail_q <= queue_tail_q == 2'(QUEUE_DEPTH - 1) ? '0 : queue_tail_q + 1'b1;
        end
        if (pop) begin
          queue_head_q <= queue_head_q == 2'(QUEUE_DEPTH - 1) ? '0 : queue_head_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (queue_push) begin
        queue_q[queue_tail_q] <= rd_data;
      end
    end

    jv_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (push),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(in_data_i),
        .rd_en_i  (fetch),
        .rd_addr_i(rd_ptr_q),
        .rd_data_o(rd_data)
    );

    assign out_valid_o = queue_count_q != '0;
    assign out_data_o  = queue_q[queue_head_q];

    `JV_ASSERT(queue_bound_a, 3'(queue_count_q) + 3'(fetch_q) <= 3'(QUEUE_DEPTH))
    `JV_ASSERT(stored_bound_a, stored_q <= count_q)
  end

  // checks
  `JV_ASSERT_HS(out_hs_a, out_valid_o, out_ready_i, out_data_o)
  if (DEPTH + 1 < 2 ** COUNT_W) begin : g_count_check
    `JV_ASSERT(count_bound_a, count_q <= COUNT_W'(DEPTH))
  end

endmodule

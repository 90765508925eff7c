module jv_huff_event_count (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic ready_i
);

  localparam int unsigned COUNT_W = 32;

  logic [COUNT_W-1:0] accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else if (valid_i && ready_i) begin
      accepted_q <= accepted_q + 1'b1;
    end
  end

endmodule

// the burst tests hold hist_valid_i for millions of cycles and read this count instead of
// sampling the handshake in every cycle
bind jv_huff jv_huff_event_count u_event_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(hist_valid_i),
    .ready_i(hist_ready_o)
);

module fakeram_64x22 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 5:0] addr_in,
    input      [21:0] wd_in,
    output reg [21:0] rd_out
);

  reg [21:0] mem[0:63];

  // read before write, so the output also changes on a write
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule

`include "jv_assert.svh"

module jv_huff_build_alpha
  import jv_pkg::*;
(
    input  jv_table_e             table_i,
    input  logic      [SYM_W-1:0] symbol_i,
    output logic      [SYM_W-1:0] next_o,
    output logic                  last_o
);

  localparam logic [3:0] AC_MAX_SIZE = 4'd10;
  localparam logic [3:0] ZRL_RUN = 4'hF;

  logic [3:0] run;
  logic [3:0] size;

  assign run  = symbol_i[7:4];
  assign size = symbol_i[3:0];

  // ascending symbol values, AC steps over the unused run/size slots
  always_comb begin
    next_o = symbol_i + 1'b1;
    last_o = 1'b0;
    case (table_i)
      TBL_DC_LUMA, TBL_DC_CHROMA: begin
        last_o = symbol_i == SYM_W'(DC_SYMS - 1);
      end
      TBL_AC_LUMA, TBL_AC_CHROMA: begin
        last_o = run == ZRL_RUN && size == AC_MAX_SIZE;
        if (size == AC_MAX_SIZE) begin
          next_o = run == ZRL_RUN - 1'b1 ? {ZRL_RUN, 4'h0} : {run + 1'b1, 4'h1};
        end
      end
      default: begin
        last_o = symbol_i == SYM_W'(SIDE_SYMS - 1);
      end
    endcase
  end

  `JV_ASSERT_COMB(ascending_a, last_o || next_o > symbol_i)

endmodule

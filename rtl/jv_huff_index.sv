`include "jv_assert.svh"

module jv_huff_index
  import jv_pkg::*;
#(
    localparam int unsigned INDEX_W = 9
) (
    input  jv_table_e               table_i,
    input  logic      [  SYM_W-1:0] symbol_i,
    output logic      [INDEX_W-1:0] index_o,
    output logic                    valid_o
);

  // entry bases of the dense layout, 412 entries in all
  localparam logic [INDEX_W-1:0] BASE_DC_LUMA = 9'd0;
  localparam logic [INDEX_W-1:0] BASE_AC_LUMA = 9'd12;
  localparam logic [INDEX_W-1:0] BASE_DC_CHROMA = 9'd174;
  localparam logic [INDEX_W-1:0] BASE_AC_CHROMA = 9'd186;
  localparam logic [INDEX_W-1:0] BASE_SIDE = 9'd348;

  logic [3:0] run;
  logic [3:0] size;
  logic [INDEX_W-1:0] ac_offset;
  logic ac_valid;
  logic [INDEX_W-1:0] base;
  logic [INDEX_W-1:0] offset;

  assign run  = symbol_i[7:4];
  assign size = symbol_i[3:0];

  // EOB at 0, ZRL at 1, then run * 10 + size + 1
  always_comb begin
    if (symbol_i == 8'h00) begin
      ac_offset = '0;
      ac_valid  = 1'b1;
    end else if (symbol_i == 8'hF0) begin
      ac_offset = 9'd1;
      ac_valid  = 1'b1;
    end else begin
      ac_offset = {2'b0, run, 3'b0} + {4'b0, run, 1'b0} + {5'b0, size} + 9'd1;
      ac_valid  = size != 4'd0 && size <= 4'd10;
    end
  end

  always_comb begin
    case (table_i)
      TBL_DC_LUMA: begin
        base    = BASE_DC_LUMA;
        offset  = {1'b0, symbol_i};
        valid_o = symbol_i < 8'(DC_SYMS);
      end
      TBL_AC_LUMA: begin
        base    = BASE_AC_LUMA;
        offset  = ac_offset;
        valid_o = ac_valid;
      end
      TBL_DC_CHROMA: begin
        base    = BASE_DC_CHROMA;
        offset  = {1'b0, symbol_i};
        valid_o = symbol_i < 8'(DC_SYMS);
      end
      TBL_AC_CHROMA: begin
        base    = BASE_AC_CHROMA;
        offset  = ac_offset;
        valid_o = ac_valid;
      end
      TBL_SIDE: begin
        base    = BASE_SIDE;
        offset  = {1'b0, symbol_i};
        valid_o = symbol_i < 8'(SIDE_SYMS);
      end
      default: begin
        base    = '0;
        offset  = '0;
        valid_o = 1'b0;
      end
    endcase
  end

  // an invalid symbol reads entry 0, which the caller masks
  assign index_o = valid_o ? base + offset : '0;

  `JV_ASSERT_COMB(index_range_a, !valid_o || index_o < INDEX_W'(412))

endmodule

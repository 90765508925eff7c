`include "jv_assert.svh"

module jv_huff_index
  import jv_pkg::*;
(
    input  jv_table_e                    table_i,
    input  logic      [       SYM_W-1:0] symbol_i,
    output logic      [CODE_INDEX_W-1:0] index_o,
    output logic                         valid_o
);

  logic [3:0] run;
  logic [3:0] size;
  logic [CODE_INDEX_W-1:0] ac_offset;
  logic ac_valid;
  logic [CODE_INDEX_W-1:0] base;
  logic [CODE_INDEX_W-1:0] offset;

  assign run  = symbol_i[7:4];
  assign size = symbol_i[3:0];

  // EOB at 0, ZRL at 1, then run * 10 + size + 1
  always_comb begin
    if (symbol_i == 8'h00) begin
      ac_offset = '0;
      ac_valid  = 1'b1;
    end else if (symbol_i == 8'hF0) begin
      ac_offset = CODE_INDEX_W'(1);
      ac_valid  = 1'b1;
    end else begin
      ac_offset = (CODE_INDEX_W'(run) << 3) + (CODE_INDEX_W'(run) << 1) + CODE_INDEX_W'(size)
          + CODE_INDEX_W'(1);
      ac_valid = size != 4'd0 && size <= 4'd10;
    end
  end

  always_comb begin
    case (table_i)
      TBL_DC_LUMA: begin
        base    = CODE_INDEX_W'(CODE_BASE_DC_LUMA);
        offset  = CODE_INDEX_W'(symbol_i);
        valid_o = symbol_i < SYM_W'(DC_SYMS);
      end
      TBL_AC_LUMA: begin
        base    = CODE_INDEX_W'(CODE_BASE_AC_LUMA);
        offset  = ac_offset;
        valid_o = ac_valid;
      end
      TBL_DC_CHROMA: begin
        base    = CODE_INDEX_W'(CODE_BASE_DC_CHROMA);
        offset  = CODE_INDEX_W'(symbol_i);
        valid_o = symbol_i < SYM_W'(DC_SYMS);
      end
      TBL_AC_CHROMA: begin
        base    = CODE_INDEX_W'(CODE_BASE_AC_CHROMA);
        offset  = ac_offset;
        valid_o = ac_valid;
      end
      TBL_SIDE: begin
        base    = CODE_INDEX_W'(CODE_BASE_SIDE);
        offset  = CODE_INDEX_W'(symbol_i);
        valid_o = symbol_i < SYM_W'(SIDE_SYMS);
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

  `JV_ASSERT_COMB(index_range_a, !valid_o || index_o < CODE_INDEX_W'(CODE_ENTRIES))

endmodule

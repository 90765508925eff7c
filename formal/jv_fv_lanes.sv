module jv_fv_lanes
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    parameter int unsigned SETS = 2,
    parameter int unsigned SIDE_USED = 1,
    // a harness that leaves the side lengths free answers no side look-up
    parameter bit ANSWER_SIDE = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [LEN_LANES-1:0]             rd_valid_i,
    input logic      [LEN_LANES-1:0]             rd_dflt_i,
    input jv_table_e [LEN_LANES-1:0]             rd_table_i,
    input logic      [LEN_LANES-1:0][ SYM_W-1:0] rd_symbol_i,
    input logic      [LEN_LANES-1:0][CLEN_W-1:0] rd_len_i,

    input logic [SETS-1:0][SIDE_USED-1:0][ CLEN_W-1:0]             side_table_i,
    input logic [SETS-1:0][          1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_table_i,
    input logic [SETS-1:0][          1:0][ CLEN_W-1:0]             eob_table_i,
    input logic [SETS-1:0][          1:0][ CLEN_W-1:0]             zrl_table_i,

    output logic      [LEN_LAT-1:0][LEN_LANES-1:0]            valid_o,
    output logic      [LEN_LAT-1:0][LEN_LANES-1:0]            dflt_o,
    output jv_table_e [LEN_LAT-1:0][LEN_LANES-1:0]            table_o,
    output logic      [LEN_LAT-1:0][LEN_LANES-1:0][SYM_W-1:0] symbol_o,
    output logic                                              answered_o
);

  // look-ups in flight, the oldest answered now
  logic [LEN_LAT-1:0][LEN_LANES-1:0] valid_q;
  logic [LEN_LAT-1:0][LEN_LANES-1:0] dflt_q;
  jv_table_e [LEN_LAT-1:0][LEN_LANES-1:0] table_q;
  logic [LEN_LAT-1:0][LEN_LANES-1:0][SYM_W-1:0] symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LEN_LAT-2:0], rd_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    dflt_q   <= {dflt_q[LEN_LAT-2:0], rd_dflt_i};
    table_q  <= {table_q[LEN_LAT-2:0], rd_table_i};
    symbol_q <= {symbol_q[LEN_LAT-2:0], rd_symbol_i};
  end

  assign valid_o  = valid_q;
  assign dflt_o   = dflt_q;
  assign table_o  = table_q;
  assign symbol_o = symbol_q;

  // each answer from the tables of its set
  always_comb begin
    answered_o = 1'b1;
    for (int i = 0; i < LEN_LANES; i++) begin
      logic dflt;
      logic chroma;
      jv_table_e table_id;
      logic [SYM_W-1:0] symbol;
      dflt = dflt_q[LEN_LAT-1][i];
      table_id = table_q[LEN_LAT-1][i];
      symbol = symbol_q[LEN_LAT-1][i];
      chroma = table_id == TBL_DC_CHROMA || table_id == TBL_AC_CHROMA;
      if (valid_q[LEN_LAT-1][i]) begin
        if (ANSWER_SIDE && table_id == TBL_SIDE && symbol < SYM_W'(SIDE_USED)) begin
          answered_o = answered_o && rd_len_i[i] == side_table_i[dflt][symbol];
        end else if ((table_id == TBL_DC_LUMA || table_id == TBL_DC_CHROMA) &&
                     symbol < SYM_W'(DC_SYMS)) begin
          answered_o = answered_o && rd_len_i[i] == dc_table_i[dflt][chroma][symbol[3:0]];
        end else if ((table_id == TBL_AC_LUMA || table_id == TBL_AC_CHROMA) &&
                     symbol == SYM_EOB) begin
          answered_o = answered_o && rd_len_i[i] == eob_table_i[dflt][chroma];
        end else if ((table_id == TBL_AC_LUMA || table_id == TBL_AC_CHROMA) &&
                     symbol == SYM_ZRL) begin
          answered_o = answered_o && rd_len_i[i] == zrl_table_i[dflt][chroma];
        end
      end
    end
  end

endmodule

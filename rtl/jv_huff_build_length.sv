`include "jv_assert.svh"

module jv_huff_build_length
  import jv_pkg::*;
#(
    localparam int unsigned LEAF_W = HIST_CNT_W + 1,
    localparam int unsigned ELEM_W = LEAF_W + SYM_W,
    localparam int unsigned POS_W = SYM_W + 1,
    localparam int unsigned NUM_LISTS = 16
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic [    POS_W-1:0]            leaves_i,
    input  logic [NUM_LISTS-1:0][POS_W-1:0] c_i,
    output logic                            done_o,
    output logic                            leaf_rd_en_o,
    output logic [    SYM_W-1:0]            leaf_rd_addr_o,
    input  logic [   ELEM_W-1:0]            leaf_rd_data_i,
    output logic                            len_wr_en_o,
    output logic [    SYM_W-1:0]            len_wr_addr_o,
    output logic [   CLEN_W-1:0]            len_wr_data_o,
    output logic [NUM_LISTS-1:0][SYM_W-1:0] bits_o,
    output logic [   CLEN_W-1:0]            pseudo_len_o
);

  typedef struct packed {
    logic [LEAF_W-1:0] weight;
    logic [SYM_W-1:0]  symbol;
  } elem_t;

  logic reading_q;
  logic [SYM_W-1:0] rd_pos_q;
  logic [POS_W-1:0] left_q;
  logic data_valid_q;
  logic [SYM_W-1:0] data_pos_q;
  elem_t leaf;
  logic [NUM_LISTS-1:0] deeper;
  logic len_valid_q;
  logic [CLEN_W-1:0] len_q;
  logic [SYM_W-1:0] len_symbol_q;
  logic len_pseudo_q;
  logic [NUM_LISTS-1:0][SYM_W-1:0] bits_q;
  logic [CLEN_W-1:0] pseudo_len_q;

  assign leaf = leaf_rd_data_i;
  assign leaf_rd_en_o = reading_q;
  assign leaf_rd_addr_o = rd_pos_q;

  // the leaf at sorted position i is one deeper for every list with i < c(l)
  always_comb begin
    for (int l = 0; l < NUM_LISTS; l++) begin
      deeper[l] = POS_W'(data_pos_q) < c_i[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      rd_pos_q <= '0;
      left_q <= '0;
      data_valid_q <= 1'b0;
      data_pos_q <= '0;
      len_valid_q <= 1'b0;
      len_q <= '0;
      len_symbol_q <= '0;
      len_pseudo_q <= 1'b0;
      bits_q <= '0;
      pseudo_len_q <= '0;
    end else begin
      if (start_i) begin
        reading_q <= 1'b1;
        rd_pos_q <= '0;
        left_q <= leaves_i;
        bits_q <= '0;
      end else if (reading_q) begin
        rd_pos_q <= rd_pos_q + 1'b1;
        left_q <= left_q - 1'b1;
        reading_q <= left_q != POS_W'(1);
      end

      data_valid_q <= reading_q;
      data_pos_q   <= rd_pos_q;

      len_valid_q  <= data_valid_q;
      if (data_valid_q) begin
        len_q <= CLEN_W'($countones(deeper));
        len_symbol_q <= leaf.symbol;
        len_pseudo_q <= leaf.weight == '0;
      end

      // the pseudo-symbol is left out of BITS
      if (len_valid_q) begin
        if (len_pseudo_q) begin
          pseudo_len_q <= len_q;
        end else begin
          bits_q[len_q-1'b1] <= bits_q[len_q-1'b1] + 1'b1;
        end
      end
    end
  end

  assign len_wr_en_o = len_valid_q && !len_pseudo_q;
  assign len_wr_addr_o = len_symbol_q;
  assign len_wr_data_o = len_q;
  assign bits_o = bits_q;
  assign pseudo_len_o = pseudo_len_q;
  assign done_o = len_valid_q && !data_valid_q;

  `JV_ASSERT_NEVER(length_range_a, len_valid_q && (len_q == '0 || len_q > CLEN_W'(NUM_LISTS)))
  `JV_ASSERT_NEVER(length_pseudo_a,
                   len_valid_q && !len_pseudo_q && len_q > pseudo_len_q && pseudo_len_q != '0)

endmodule

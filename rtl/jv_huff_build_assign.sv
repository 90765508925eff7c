`include "jv_assert.svh"

module jv_huff_build_assign
  import jv_pkg::*;
#(
    localparam int unsigned NUM_LISTS = 16,
    localparam int unsigned BASE_W = CODE_W + 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  jv_table_e                               table_i,
    input  logic        [NUM_LISTS-1:0][ SYM_W-1:0] bits_i,
    input  logic        [NUM_LISTS-1:0][ SYM_W-1:0] count_i,
    input  logic signed [NUM_LISTS-1:0][BASE_W-1:0] base_i,
    output logic                                    done_o,
    output logic                                    len_rd_en_o,
    output logic        [    SYM_W-1:0]             len_rd_addr_o,
    input  logic        [   CLEN_W-1:0]             len_rd_data_i,
    output logic                                    code_wr_valid_o,
    output jv_table_e                               code_wr_table_o,
    output logic        [    SYM_W-1:0]             code_wr_symbol_o,
    output logic        [   CODE_W-1:0]             code_wr_code_o,
    output logic        [   CLEN_W-1:0]             code_wr_len_o,
    output logic                                    dht_wr_valid_o,
    output jv_table_e                               dht_wr_table_o,
    output logic        [          7:0]             dht_wr_index_o,
    output logic        [          7:0]             dht_wr_data_o
);

  localparam int unsigned K_W = $clog2(NUM_LISTS);
  localparam logic [7:0] HUFFVAL_BASE = 8'(NUM_LISTS);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BITS,
    ST_SYMBOLS
  } state_e;

  state_e state_q;
  jv_table_e table_q;
  logic [K_W-1:0] k_q;

  // symbols in ascending value, one length read per cycle
  logic [SYM_W-1:0] symbol_q;
  logic [SYM_W-1:0] symbol_next;
  logic symbol_last;

  jv_huff_build_alpha u_alpha (
      .table_i (table_q),
      .symbol_i(symbol_q),
      .next_o  (symbol_next),
      .last_o  (symbol_last)
  );

  assign len_rd_en_o   = state_q == ST_SYMBOLS;
  assign len_rd_addr_o = symbol_q;

  // canonical position p of each symbol within its length
  logic [NUM_LISTS-1:0][SYM_W-1:0] next_q;
  logic read_valid_q;
  logic read_last_q;
  logic [SYM_W-1:0] read_symbol_q;
  logic [K_W-1:0] read_k;
  logic pos_valid_q;
  logic pos_last_q;
  logic [SYM_W-1:0] pos_symbol_q;
  logic [SYM_W-1:0] pos_q;
  logic [CLEN_W-1:0] pos_len_q;
  logic signed [BASE_W-1:0] pos_base_q;
  logic [BASE_W-1:0] code_full;

  assign read_k = K_W'(len_rd_data_i - 1'b1);
  assign code_full = BASE_W'(pos_q) - pos_base_q;

  // result writes
  logic code_valid_q;
  logic [SYM_W-1:0] code_symbol_q;
  logic [CODE_W-1:0] code_q;
  logic [CLEN_W-1:0] code_len_q;
  logic dht_valid_q;
  logic [7:0] dht_index_q;
  logic [7:0] dht_data_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      table_q <= TBL_DC_LUMA;
      k_q <= '0;
      symbol_q <= '0;
      next_q <= '0;
      read_valid_q <= 1'b0;
      read_last_q <= 1'b0;
      read_symbol_q <= '0;
      pos_valid_q <= 1'b0;
      pos_last_q <= 1'b0;
      pos_symbol_q <= '0;
      pos_q <= '0;
      pos_len_q <= '0;
      pos_base_q <= '0;
      code_valid_q <= 1'b0;
      code_symbol_q <= '0;
      code_q <= '0;
      code_len_q <= '0;
      dht_valid_q <= 1'b0;
      dht_index_q <= '0;
      dht_data_q <= '0;
      done_q <= 1'b0;
    end else begin
      code_valid_q <= 1'b0;
      dht_valid_q <= 1'b0;
      done_q <= 1'b0;

      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_BITS;
            table_q <= table_i;
            k_q <= '0;
          end
        end

        // BITS(k) at index k - 1
        ST_BITS: begin
          dht_valid_q <= 1'b1;
          dht_index_q <= 8'(k_q);
          dht_data_q <= bits_i[k_q];
          k_q <= k_q + 1'b1;
          if (k_q == K_W'(NUM_LISTS - 1)) begin
            state_q  <= ST_SYMBOLS;
            symbol_q <= '0;
            next_q   <= count_i;
          end
        end

        ST_SYMBOLS: begin
          symbol_q <= symbol_next;
          if (symbol_last) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

      read_valid_q <= state_q == ST_SYMBOLS;
      read_last_q <= symbol_last;
      read_symbol_q <= symbol_q;

      // consecutive symbols of one length see the updated position
      pos_valid_q <= read_valid_q;
      pos_last_q <= read_last_q;
      if (read_valid_q) begin
        pos_symbol_q <= read_symbol_q;
        pos_q <= next_q[read_k];
        pos_len_q <= len_rd_data_i;
        pos_base_q <= base_i[read_k];
        next_q[read_k] <= next_q[read_k] + 1'b1;
      end

      if (pos_valid_q) begin
        code_valid_q <= 1'b1;
        code_symbol_q <= pos_symbol_q;
        code_q <= CODE_W'(code_full);
        code_len_q <= pos_len_q;
        dht_valid_q <= 1'b1;
        dht_index_q <= HUFFVAL_BASE + pos_q;
        dht_data_q <= pos_symbol_q;
        done_q <= pos_last_q;
      end
    end
  end

  assign code_wr_valid_o = code_valid_q;
  assign code_wr_table_o = table_q;
  assign code_wr_symbol_o = code_symbol_q;
  assign code_wr_code_o = code_q;
  assign code_wr_len_o = code_len_q;
  assign dht_wr_valid_o = dht_valid_q;
  assign dht_wr_table_o = table_q;
  assign dht_wr_index_o = dht_index_q;
  assign dht_wr_data_o = dht_data_q;
  assign done_o = done_q;

  `JV_ASSERT_NEVER(assign_len_range_a,
                   read_valid_q && (len_rd_data_i == '0 || len_rd_data_i > CLEN_W'(NUM_LISTS)))
  `JV_ASSERT_NEVER(assign_code_sign_a, pos_valid_q && code_full[CODE_W])
  `JV_ASSERT_NEVER(assign_code_width_a,
                   code_valid_q && (CODE_W + 1)'(code_q) >= (CODE_W + 1)'(1) << code_len_q)
  `JV_ASSERT_NEVER(assign_start_busy_a, start_i && state_q != ST_IDLE)

endmodule

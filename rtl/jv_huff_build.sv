`include "jv_assert.svh"

module jv_huff_build
  import jv_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    output logic                       busy_o,
    output logic                       done_o,
    output logic                       hist_rd_valid_o,
    input  logic                       hist_rd_ready_i,
    output jv_table_e                  hist_rd_table_o,
    output logic      [     SYM_W-1:0] hist_rd_symbol_o,
    output logic                       hist_rd_clear_o,
    input  logic                       hist_rd_count_valid_i,
    input  logic      [HIST_CNT_W-1:0] hist_rd_count_i,
    output logic                       code_wr_valid_o,
    output jv_table_e                  code_wr_table_o,
    output logic      [     SYM_W-1:0] code_wr_symbol_o,
    output logic      [    CODE_W-1:0] code_wr_code_o,
    output logic      [    CLEN_W-1:0] code_wr_len_o,
    output logic                       dht_wr_valid_o,
    output jv_table_e                  dht_wr_table_o,
    output logic      [           7:0] dht_wr_index_o,
    output logic      [           7:0] dht_wr_data_o
);

  localparam int unsigned LEAF_W = HIST_CNT_W + 1;
  localparam int unsigned ELEM_W = LEAF_W + SYM_W;
  localparam int unsigned POS_W = SYM_W + 1;
  localparam int unsigned SORT_PKG_W = LEAF_W + 1;
  localparam int unsigned NUM_LISTS = 16;
  localparam int unsigned BASE_W = CODE_W + 1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SORT_START,
    ST_SORT,
    ST_MERGE,
    ST_LENGTH,
    ST_CANON_START,
    ST_CANON,
    ST_ASSIGN
  } state_e;

  state_e state_q;
  jv_table_e table_q;
  logic [POS_W-1:0] leaves;
  logic last_table;
  logic sort_start;
  logic sort_done;
  logic merge_start;
  logic merge_done;
  logic length_start;
  logic length_done;
  logic canon_start;
  logic canon_done;
  logic assign_start;
  logic assign_done;

  // alphabet plus the pseudo-symbol
  always_comb begin
    case (table_q)
      TBL_DC_LUMA, TBL_DC_CHROMA: leaves = POS_W'(DC_SYMS + 1);
      TBL_AC_LUMA, TBL_AC_CHROMA: leaves = POS_W'(AC_SYMS + 1);
      default: leaves = POS_W'(SIDE_SYMS + 1);
    endcase
  end

  assign last_table   = table_q == jv_table_e'(NUM_TABLES - 1);
  assign sort_start   = state_q == ST_SORT_START;
  assign merge_start  = state_q == ST_SORT && sort_done;
  assign length_start = state_q == ST_MERGE && merge_done;
  assign canon_start  = state_q == ST_CANON_START;
  assign assign_start = state_q == ST_CANON && canon_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      table_q <= TBL_DC_LUMA;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_SORT_START;
            table_q <= TBL_DC_LUMA;
          end
        end
        ST_SORT_START: state_q <= ST_SORT;
        ST_SORT: begin
          if (sort_done) begin
            state_q <= ST_MERGE;
          end
        end
        ST_MERGE: begin
          if (merge_done) begin
            state_q <= ST_LENGTH;
          end
        end
        // BITS settle in the cycle after the last length
        ST_LENGTH: begin
          if (length_done) begin
            state_q <= ST_CANON_START;
          end
        end
        ST_CANON_START: state_q <= ST_CANON;
        ST_CANON: begin
          if (canon_done) begin
            state_q <= ST_ASSIGN;
          end
        end
        ST_ASSIGN: begin
          if (assign_done) begin
            if (last_table) begin
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_SORT_START;
              table_q <= jv_table_e'(table_q + 1'b1);
            end
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign busy_o = state_q != ST_IDLE;
  assign done_o = state_q == ST_ASSIGN && assign_done && last_table;

  // sorted leaves
  logic leaf_wr_en;
  logic [SYM_W-1:0] leaf_wr_addr;
  logic [ELEM_W-1:0] leaf_wr_data;
  logic leaf_rd_en;
  logic [SYM_W-1:0] leaf_rd_addr;
  logic [ELEM_W-1:0] leaf_rd_data;
  logic merge_leaf_rd_en;
  logic [SYM_W-1:0] merge_leaf_rd_addr;
  logic length_leaf_rd_en;
  logic [SYM_W-1:0] length_leaf_rd_addr;

  assign leaf_rd_en   = merge_leaf_rd_en || length_leaf_rd_en;
  assign leaf_rd_addr = state_q == ST_MERGE ? merge_leaf_rd_addr : length_leaf_rd_addr;

  jv_ram_1r1w #(
      .DEPTH(2 ** SYM_W),
      .WIDTH(ELEM_W)
  ) u_leaf (
      .clk_i    (clk_i),
      .wr_en_i  (leaf_wr_en),
      .wr_addr_i(leaf_wr_addr),
      .wr_data_i(leaf_wr_data),
      .rd_en_i  (leaf_rd_en),
      .rd_addr_i(leaf_rd_addr),
      .rd_data_o(leaf_rd_data)
  );

  // code lengths by symbol value
  logic len_wr_en;
  logic [SYM_W-1:0] len_wr_addr;
  logic [CLEN_W-1:0] len_wr_data;
  logic len_rd_en;
  logic [SYM_W-1:0] len_rd_addr;
  logic [CLEN_W-1:0] len_rd_data;

  jv_ram_1r1w #(
      .DEPTH(2 ** SYM_W),
      .WIDTH(CLEN_W)
  ) u_len (
      .clk_i    (clk_i),
      .wr_en_i  (len_wr_en),
      .wr_addr_i(len_wr_addr),
      .wr_data_i(len_wr_data),
      .rd_en_i  (len_rd_en),
      .rd_addr_i(len_rd_addr),
      .rd_data_o(len_rd_data)
  );

  // build steps
  logic pkg_wr_en;
  logic [SYM_W-1:0] pkg_wr_addr;
  logic [SORT_PKG_W-1:0] pkg_wr_data;
  logic [NUM_LISTS-1:0][POS_W-1:0] c;
  logic [NUM_LISTS-1:0][SYM_W-1:0] bits;
  logic [CLEN_W-1:0] pseudo_len;
  logic [NUM_LISTS-1:0][CODE_W-1:0] first;
  logic [NUM_LISTS-1:0][SYM_W-1:0] count;
  logic signed [NUM_LISTS-1:0][BASE_W-1:0] base;

  jv_huff_build_sort u_sort (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .start_i              (sort_start),
      .table_i              (table_q),
      .leaves_i             (leaves),
      .done_o               (sort_done),
      .hist_rd_valid_o      (hist_rd_valid_o),
      .hist_rd_ready_i      (hist_rd_ready_i),
      .hist_rd_table_o      (hist_rd_table_o),
      .hist_rd_symbol_o     (hist_rd_symbol_o),
      .hist_rd_clear_o      (hist_rd_clear_o),
      .hist_rd_count_valid_i(hist_rd_count_valid_i),
      .hist_rd_count_i      (hist_rd_count_i),
      .leaf_wr_en_o         (leaf_wr_en),
      .leaf_wr_addr_o       (leaf_wr_addr),
      .leaf_wr_data_o       (leaf_wr_data),
      .pkg_wr_en_o          (pkg_wr_en),
      .pkg_wr_addr_o        (pkg_wr_addr),
      .pkg_wr_data_o        (pkg_wr_data)
  );

  jv_huff_build_merge u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (merge_start),
      .leaves_i      (leaves),
      .done_o        (merge_done),
      .pkg_wr_en_i   (pkg_wr_en),
      .pkg_wr_addr_i (pkg_wr_addr),
      .pkg_wr_data_i (pkg_wr_data),
      .leaf_rd_en_o  (merge_leaf_rd_en),
      .leaf_rd_addr_o(merge_leaf_rd_addr),
      .leaf_rd_data_i(leaf_rd_data[ELEM_W-1:SYM_W]),
      .c_o           (c)
  );

  jv_huff_build_length u_length (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (length_start),
      .leaves_i      (leaves),
      .c_i           (c),
      .done_o        (length_done),
      .leaf_rd_en_o  (length_leaf_rd_en),
      .leaf_rd_addr_o(length_leaf_rd_addr),
      .leaf_rd_data_i(leaf_rd_data),
      .len_wr_en_o   (len_wr_en),
      .len_wr_addr_o (len_wr_addr),
      .len_wr_data_o (len_wr_data),
      .bits_o        (bits),
      .pseudo_len_o  (pseudo_len)
  );

  jv_huff_build_canon u_canon (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(canon_start),
      .bits_i (bits),
      .done_o (canon_done),
      .first_o(first),
      .count_o(count),
      .base_o (base)
  );

  jv_huff_build_assign u_assign (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (assign_start),
      .table_i         (table_q),
      .bits_i          (bits),
      .count_i         (count),
      .base_i          (base),
      .done_o          (assign_done),
      .len_rd_en_o     (len_rd_en),
      .len_rd_addr_o   (len_rd_addr),
      .len_rd_data_i   (len_rd_data),
      .code_wr_valid_o (code_wr_valid_o),
      .code_wr_table_o (code_wr_table_o),
      .code_wr_symbol_o(code_wr_symbol_o),
      .code_wr_code_o  (code_wr_code_o),
      .code_wr_len_o   (code_wr_len_o),
      .dht_wr_valid_o  (dht_wr_valid_o),
      .dht_wr_table_o  (dht_wr_table_o),
      .dht_wr_index_o  (dht_wr_index_o),
      .dht_wr_data_o   (dht_wr_data_o)
  );

  `JV_ASSERT_NEVER(build_start_busy_a, start_i && busy_o)
  `JV_ASSERT_KNOWN(
      build_code_known_a, {
      code_wr_valid_o,
      code_wr_valid_o ? {code_wr_table_o, code_wr_symbol_o, code_wr_code_o, code_wr_len_o} : 32'h0})
  `JV_ASSERT_KNOWN(build_dht_known_a, {
                   dht_wr_valid_o,
                   dht_wr_valid_o ? {dht_wr_table_o, dht_wr_index_o, dht_wr_data_o} : 19'h0})
  `JV_ASSERT_NEVER(build_code_len_a,
                   code_wr_valid_o && (code_wr_len_o == '0 || code_wr_len_o > CLEN_W'(NUM_LISTS)))

`ifndef SYNTHESIS
  // running Kraft sum of the written codes, the pseudo-symbol fills the last slot
  localparam int unsigned KRAFT_W = NUM_LISTS + 2;
  localparam logic [KRAFT_W-1:0] KRAFT_ONE = KRAFT_W'(1) << NUM_LISTS;

  logic [KRAFT_W-1:0] kraft_q;
  logic [KRAFT_W-1:0] kraft_next;
  logic [KRAFT_W-1:0] kraft_total;
  logic [POS_W-1:0] written_q;
  logic [CLEN_W-1:0] length_index;
  logic [CODE_W:0] length_first;
  logic [CODE_W:0] length_end;
  logic length_legal;
  logic code_outside;

  always_comb begin
    kraft_next = kraft_q;
    if (code_wr_valid_o) begin
      kraft_next = kraft_next + (KRAFT_W'(1) << (CLEN_W'(NUM_LISTS) - code_wr_len_o));
    end
  end

  assign kraft_total = kraft_next + (KRAFT_W'(1) << (CLEN_W'(NUM_LISTS) - pseudo_len));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kraft_q   <= '0;
      written_q <= '0;
    end else if (assign_done) begin
      kraft_q   <= '0;
      written_q <= '0;
    end else begin
      kraft_q   <= kraft_next;
      written_q <= written_q + POS_W'(code_wr_valid_o);
    end
  end

  // every code lies among the codes of its length
  assign length_legal = code_wr_len_o != '0 && code_wr_len_o <= CLEN_W'(NUM_LISTS);
  assign length_index = length_legal ? code_wr_len_o - 1'b1 : '0;
  assign length_first = (CODE_W + 1)'(first[length_index]);
  assign length_end = length_first + (CODE_W + 1)'(bits[length_index]);
  assign code_outside = (CODE_W + 1)'(code_wr_code_o) < length_first
      || (CODE_W + 1)'(code_wr_code_o) >= length_end;

  `JV_ASSERT_NEVER(build_kraft_a, assign_done && kraft_total != KRAFT_ONE)
  `JV_ASSERT_NEVER(build_code_range_a, code_wr_valid_o && length_legal && code_outside)
  `JV_ASSERT_NEVER(build_code_count_a,
                   assign_done && written_q + POS_W'(code_wr_valid_o) != leaves - 1'b1)
`endif

endmodule

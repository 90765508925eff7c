`include "jv_assert.svh"

module jv_huff_build_merge
  import jv_pkg::*;
#(
    localparam int unsigned LEAF_W = HIST_CNT_W + 1,
    localparam int unsigned POS_W = SYM_W + 1,
    localparam int unsigned SORT_PKG_W = LEAF_W + 1,
    localparam int unsigned NUM_LISTS = 16,
    // a package of list l holds each leaf at most 16 - l times, 15 x 163 x 2^24 < 2^36
    localparam int unsigned PKG_W = 36
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic [     POS_W-1:0]            leaves_i,
    output logic                             done_o,
    input  logic                             pkg_wr_en_i,
    input  logic [     SYM_W-1:0]            pkg_wr_addr_i,
    input  logic [SORT_PKG_W-1:0]            pkg_wr_data_i,
    output logic                             leaf_rd_en_o,
    output logic [     SYM_W-1:0]            leaf_rd_addr_o,
    input  logic [    LEAF_W-1:0]            leaf_rd_data_i,
    output logic [ NUM_LISTS-1:0][POS_W-1:0] c_o
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned BIT_AW = $clog2(WORD_W);
  localparam int unsigned WORD_AW = POS_W - BIT_AW;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned MAP_AW = LEVEL_W + WORD_AW;
  localparam int unsigned MAP_W = POS_W + WORD_W;
  localparam logic [LEVEL_W-1:0] TOP_LEVEL = LEVEL_W'(NUM_LISTS - 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LIST_START,
    ST_MERGE,
    ST_DRAIN,
    ST_FLUSH,
    ST_WALK_READ,
    ST_WALK_COUNT,
    ST_WALK_NEXT
  } state_e;

  typedef struct packed {
    logic [POS_W-1:0]  leaves_before;
    logic [WORD_W-1:0] bits;
  } map_word_t;

  state_e state_q;
  logic [POS_W-1:0] leaves_q;
  logic [LEVEL_W-1:0] level_q;
  logic cur_q;
  logic [POS_W-1:0] pkg_count_q;

  // package rams, list l reads one and writes the other
  logic [1:0] pkg_wr_en;
  logic [SYM_W-1:0] pkg_wr_addr;
  logic [PKG_W-1:0] pkg_wr_data;
  logic [1:0] pkg_rd_en;
  logic [SYM_W-1:0] pkg_rd_addr;
  logic [1:0][PKG_W-1:0] pkg_rd_data;
  logic pkg_ram_rd;
  logic pair_wr;
  logic [SYM_W-1:0] pair_addr;
  logic [PKG_W-1:0] pair_sum;

  for (genvar p = 0; p < 2; p++) begin : g_pkg
    jv_ram_1r1w #(
        .DEPTH(2 ** SYM_W),
        .WIDTH(PKG_W)
    ) u_pkg (
        .clk_i    (clk_i),
        .wr_en_i  (pkg_wr_en[p]),
        .wr_addr_i(pkg_wr_addr),
        .wr_data_i(pkg_wr_data),
        .rd_en_i  (pkg_rd_en[p]),
        .rd_addr_i(pkg_rd_addr),
        .rd_data_o(pkg_rd_data[p])
    );
  end

  // list 15 comes from the sort into ram 0
  always_comb begin
    pkg_wr_en   = '0;
    pkg_wr_addr = pair_addr;
    pkg_wr_data = pair_sum;
    if (pkg_wr_en_i) begin
      pkg_wr_en[0] = 1'b1;
      pkg_wr_addr  = pkg_wr_addr_i;
      pkg_wr_data  = PKG_W'(pkg_wr_data_i);
    end else if (pair_wr) begin
      pkg_wr_en[!cur_q] = 1'b1;
    end
  end

  assign pkg_rd_en = {pkg_ram_rd && cur_q, pkg_ram_rd && !cur_q};

  // leaf and package streams
  logic stream_start;
  logic leaf_valid;
  logic [LEAF_W-1:0] leaf_head;
  logic pkg_valid;
  logic [PKG_W-1:0] pkg_head;
  logic [POS_W-1:0] leaf_rem_q;
  logic [POS_W-1:0] pkg_rem_q;
  logic take_leaf;
  logic emit;

  assign stream_start = state_q == ST_LIST_START;

  jv_huff_build_stream #(
      .DATA_W(LEAF_W),
      .ADDR_W(SYM_W)
  ) u_leaf_stream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (stream_start),
      .count_i     (leaves_q),
      .rd_en_o     (leaf_rd_en_o),
      .rd_addr_o   (leaf_rd_addr_o),
      .rd_data_i   (leaf_rd_data_i),
      .head_valid_o(leaf_valid),
      .head_o      (leaf_head),
      .pop_i       (emit && take_leaf)
  );

  jv_huff_build_stream #(
      .DATA_W(PKG_W),
      .ADDR_W(SYM_W)
  ) u_pkg_stream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (stream_start),
      .count_i     (pkg_count_q),
      .rd_en_o     (pkg_ram_rd),
      .rd_addr_o   (pkg_rd_addr),
      .rd_data_i   (pkg_rd_data[cur_q]),
      .head_valid_o(pkg_valid),
      .head_o      (pkg_head),
      .pop_i       (emit && !take_leaf)
  );

  // a leaf goes before a package of equal weight
  always_comb begin
    take_leaf = leaf_rem_q != '0 && (pkg_rem_q == '0 || PKG_W'(leaf_head) <= pkg_head);
    if (leaf_rem_q != '0 && pkg_rem_q != '0) begin
      emit = leaf_valid && pkg_valid;
    end else if (leaf_rem_q != '0) begin
      emit = leaf_valid;
    end else begin
      emit = pkg_rem_q != '0 && pkg_valid;
    end
    emit = emit && state_q == ST_MERGE;
  end

  // merged item, then its pairing and its bit in the leaf map
  logic item_valid_q;
  logic [PKG_W-1:0] item_weight_q;
  logic item_leaf_q;
  logic [POS_W-1:0] item_index_q;
  logic [POS_W-1:0] items_q;
  logic [PKG_W-1:0] pair_weight_q;
  logic [PKG_W:0] pair_full;
  logic [WORD_W-1:0] bits_q;
  logic [WORD_W-1:0] bits_now;
  logic [POS_W-1:0] leaf_count_q;
  logic [POS_W-1:0] word_before_q;
  logic word_end;
  logic map_wr_en;
  logic [MAP_AW-1:0] map_wr_addr;
  map_word_t map_wr_data;
  logic map_rd_en;
  logic [MAP_AW-1:0] map_rd_addr;
  map_word_t map_rd_data;

  assign pair_full = {1'b0, pair_weight_q} + {1'b0, item_weight_q};
  assign pair_sum  = pair_full[PKG_W-1:0];
  assign pair_wr   = item_valid_q && item_index_q[0];
  assign pair_addr = item_index_q[POS_W-1:1];

  always_comb begin
    bits_now = bits_q;
    bits_now[item_index_q[BIT_AW-1:0]] = item_leaf_q;
  end

  assign word_end = item_valid_q && item_index_q[BIT_AW-1:0] == '1;

  always_comb begin
    map_wr_en   = word_end || state_q == ST_FLUSH;
    map_wr_addr = {level_q, item_index_q[POS_W-1:BIT_AW]};
    map_wr_data = '{leaves_before: word_before_q, bits: bits_now};
    if (state_q == ST_FLUSH) begin
      map_wr_addr = {level_q, items_q[POS_W-1:BIT_AW]};
      map_wr_data = '{leaves_before: word_before_q, bits: bits_q};
    end
  end

  jv_ram_1r1w #(
      .DEPTH(2 ** MAP_AW),
      .WIDTH(MAP_W)
  ) u_map (
      .clk_i    (clk_i),
      .wr_en_i  (map_wr_en),
      .wr_addr_i(map_wr_addr),
      .wr_data_i(map_wr_data),
      .rd_en_i  (map_rd_en),
      .rd_addr_i(map_rd_addr),
      .rd_data_o(map_rd_data)
  );

  // selection walk from list 1 down
  logic [POS_W-1:0] select_q;
  logic [NUM_LISTS-1:0][POS_W-1:0] c_q;
  logic [POS_W-1:0] c_level_q;
  logic [WORD_W-1:0] select_mask;
  logic [WORD_W-1:0] selected_bits;
  logic [POS_W-1:0] selected_leaves;
  logic [POS_W-1:0] packages_selected;

  assign map_rd_en = state_q == ST_WALK_READ;
  assign map_rd_addr = {level_q, select_q[POS_W-1:BIT_AW]};
  assign select_mask = (WORD_W'(1) << select_q[BIT_AW-1:0]) - 1'b1;
  assign selected_bits = map_rd_data.bits & select_mask;
  assign packages_selected = select_q - c_level_q;

  assign selected_leaves = map_rd_data.leaves_before + POS_W'($countones(selected_bits));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      leaves_q <= '0;
      level_q <= '0;
      cur_q <= 1'b0;
      pkg_count_q <= '0;
      leaf_rem_q <= '0;
      pkg_rem_q <= '0;
      item_valid_q <= 1'b0;
      item_weight_q <= '0;
      item_leaf_q <= 1'b0;
      item_index_q <= '0;
      items_q <= '0;
      pair_weight_q <= '0;
      bits_q <= '0;
      leaf_count_q <= '0;
      word_before_q <= '0;
      select_q <= '0;
      c_q <= '0;
      c_level_q <= '0;
    end else begin
      item_valid_q <= emit;
      if (emit) begin
        item_weight_q <= take_leaf ? PKG_W'(leaf_head) : pkg_head;
        item_leaf_q <= take_leaf;
        item_index_q <= items_q;
        items_q <= items_q + 1'b1;
        if (take_leaf) begin
          leaf_rem_q <= leaf_rem_q - 1'b1;
        end else begin
          pkg_rem_q <= pkg_rem_q - 1'b1;
        end
      end

      if (item_valid_q) begin
        if (!item_index_q[0]) begin
          pair_weight_q <= item_weight_q;
        end
        leaf_count_q <= leaf_count_q + POS_W'(item_leaf_q);
        if (word_end) begin
          bits_q <= '0;
          word_before_q <= leaf_count_q + POS_W'(item_leaf_q);
        end else begin
          bits_q <= bits_now;
        end
      end

      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_LIST_START;
            leaves_q <= leaves_i;
            level_q <= TOP_LEVEL;
            cur_q <= 1'b0;
            pkg_count_q <= {1'b0, leaves_i[POS_W-1:1]};
            c_q <= '0;
          end
        end

        ST_LIST_START: begin
          state_q <= ST_MERGE;
          leaf_rem_q <= leaves_q;
          pkg_rem_q <= pkg_count_q;
          items_q <= '0;
          bits_q <= '0;
          leaf_count_q <= '0;
          word_before_q <= '0;
        end

        ST_MERGE: begin
          if (emit && leaf_rem_q + pkg_rem_q == POS_W'(1)) begin
            state_q <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (!item_valid_q) begin
            state_q <= ST_FLUSH;
          end
        end

        ST_FLUSH: begin
          cur_q <= !cur_q;
          pkg_count_q <= {1'b0, items_q[POS_W-1:1]};
          if (level_q == LEVEL_W'(1)) begin
            state_q  <= ST_WALK_READ;
            select_q <= {leaves_q[POS_W-2:0], 1'b0} - POS_W'(2);
          end else begin
            state_q <= ST_LIST_START;
            level_q <= level_q - 1'b1;
          end
        end

        ST_WALK_READ: begin
          state_q <= ST_WALK_COUNT;
        end

        ST_WALK_COUNT: begin
          state_q <= ST_WALK_NEXT;
          c_level_q <= selected_leaves;
          c_q[level_q-1'b1] <= selected_leaves;
        end

        ST_WALK_NEXT: begin
          select_q <= POS_W'({packages_selected, 1'b0});
          if (level_q == TOP_LEVEL) begin
            state_q <= ST_IDLE;
            c_q[NUM_LISTS-1] <= POS_W'({packages_selected, 1'b0});
          end else begin
            state_q <= ST_WALK_READ;
            level_q <= level_q + 1'b1;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign c_o = c_q;
  assign done_o = state_q == ST_WALK_NEXT && level_q == TOP_LEVEL;

  // list and selection bounds
  logic [POS_W:0] list_max;

  assign list_max = {leaves_q, 1'b0} - 1'b1;

  `JV_ASSERT_NEVER(merge_list_long_a, state_q == ST_FLUSH && {1'b0, items_q} > list_max)
  `JV_ASSERT_NEVER(merge_pkg_overflow_a, pair_wr && pair_full[PKG_W])
  `JV_ASSERT_NEVER(merge_pkg_unexpected_a, pkg_wr_en_i && state_q != ST_IDLE)
  `JV_ASSERT_NEVER(merge_select_long_a, state_q == ST_WALK_COUNT && selected_leaves > select_q)
  `JV_ASSERT_NEVER(merge_c_order_a,
                   state_q == ST_WALK_COUNT && level_q != 4'd1 && selected_leaves > c_level_q)
  `JV_ASSERT_NEVER(merge_last_select_a, done_o && {packages_selected, 1'b0} > {1'b0, leaves_q})
  `JV_ASSERT_NEVER(merge_start_busy_a, start_i && state_q != ST_IDLE)

endmodule

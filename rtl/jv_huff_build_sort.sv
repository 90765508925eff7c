`include "jv_assert.svh"

module jv_huff_build_sort
  import jv_pkg::*;
#(
    localparam int unsigned LEAF_W = HIST_CNT_W + 1,
    localparam int unsigned ELEM_W = LEAF_W + SYM_W,
    localparam int unsigned POS_W  = SYM_W + 1,
    localparam int unsigned PKG_W  = LEAF_W + 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  jv_table_e             table_i,
    input  logic      [POS_W-1:0] leaves_i,
    output logic                  done_o,

    output logic                       hist_rd_valid_o,
    input  logic                       hist_rd_ready_i,
    output jv_table_e                  hist_rd_table_o,
    output logic      [     SYM_W-1:0] hist_rd_symbol_o,
    output logic                       hist_rd_clear_o,
    input  logic                       hist_rd_count_valid_i,
    input  logic      [HIST_CNT_W-1:0] hist_rd_count_i,

    output logic              leaf_wr_en_o,
    output logic [ SYM_W-1:0] leaf_wr_addr_o,
    output logic [ELEM_W-1:0] leaf_wr_data_o,
    output logic              pkg_wr_en_o,
    output logic [ SYM_W-1:0] pkg_wr_addr_o,
    output logic [ PKG_W-1:0] pkg_wr_data_o
);

  // each run bank holds the even runs in x and the odd runs in y
  localparam int unsigned HALF_AW = SYM_W - 1;

  typedef struct packed {
    logic [LEAF_W-1:0] weight;
    logic [SYM_W-1:0]  symbol;
  } elem_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_FLUSH,
    ST_PASS_START,
    ST_PASS,
    ST_PASS_END
  } state_e;

  state_e state_q;
  jv_table_e table_q;
  logic [POS_W-1:0] leaves_q;

  // count reads, the pseudo-symbol goes in first
  logic rd_active_q;
  logic [SYM_W-1:0] rd_symbol_q;
  logic [SYM_W-1:0] rd_next;
  logic rd_last;
  logic rd_take;
  logic [SYM_W-1:0] ret_symbol_q;
  logic [SYM_W-1:0] ret_next;
  logic ret_last;
  logic ret_done_q;

  jv_huff_build_alpha u_rd_alpha (
      .table_i (table_q),
      .symbol_i(rd_symbol_q),
      .next_o  (rd_next),
      .last_o  (rd_last)
  );

  jv_huff_build_alpha u_ret_alpha (
      .table_i (table_q),
      .symbol_i(ret_symbol_q),
      .next_o  (ret_next),
      .last_o  (ret_last)
  );

  assign hist_rd_valid_o = rd_active_q;
  assign hist_rd_table_o = table_q;
  assign hist_rd_symbol_o = rd_symbol_q;
  assign hist_rd_clear_o = 1'b1;
  assign rd_take = rd_active_q && hist_rd_ready_i;

  // runs of two from pairs of arriving leaves
  logic  arrival_valid_q;
  elem_t arrival_q;
  logic  held_valid_q;
  elem_t held_q;
  logic  second_pend_q;
  elem_t second_q;
  logic  pair_side_q;
  logic  held_first;

  assign held_first = held_q.weight <= arrival_q.weight;

  // run banks
  logic bank_q;
  logic [1:0] x_wr_en;
  logic [1:0] y_wr_en;
  logic [1:0] x_rd_en;
  logic [1:0] y_rd_en;
  elem_t [1:0] x_rd_data;
  elem_t [1:0] y_rd_data;
  logic [HALF_AW-1:0] x_rd_addr;
  logic [HALF_AW-1:0] y_rd_addr;
  logic [POS_W-1:0] wr_x_q;
  logic [POS_W-1:0] wr_y_q;
  logic out_valid_q;
  elem_t out_q;
  logic out_to_y_q;
  logic out_leaf_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    jv_ram_1r1w #(
        .DEPTH(2 ** HALF_AW),
        .WIDTH(ELEM_W)
    ) u_x (
        .clk_i    (clk_i),
        .wr_en_i  (x_wr_en[b]),
        .wr_addr_i(wr_x_q[HALF_AW-1:0]),
        .wr_data_i(out_q),
        .rd_en_i  (x_rd_en[b]),
        .rd_addr_i(x_rd_addr),
        .rd_data_o(x_rd_data[b])
    );

    jv_ram_1r1w #(
        .DEPTH(2 ** HALF_AW),
        .WIDTH(ELEM_W)
    ) u_y (
        .clk_i    (clk_i),
        .wr_en_i  (y_wr_en[b]),
        .wr_addr_i(wr_y_q[HALF_AW-1:0]),
        .wr_data_i(out_q),
        .rd_en_i  (y_rd_en[b]),
        .rd_addr_i(y_rd_addr),
        .rd_data_o(y_rd_data[b])
    );

    assign x_wr_en[b] = out_valid_q && !out_leaf_q && !out_to_y_q && bank_q != 1'(b);
    assign y_wr_en[b] = out_valid_q && !out_leaf_q && out_to_y_q && bank_q != 1'(b);
  end

  // merge passes
  logic [POS_W-1:0] run_q;
  logic final_q;
  logic [POS_W-1:0] pair_left_q;
  logic [POS_W-1:0] rem_a_q;
  logic [POS_W-1:0] rem_b_q;
  logic out_side_q;
  logic [SYM_W-1:0] out_pos_q;
  logic [POS_W-1:0] next_a;
  logic [POS_W-1:0] next_b;
  logic [POS_W-1:0] after_a;
  logic stream_start;
  logic a_valid;
  logic b_valid;
  elem_t a_head;
  elem_t b_head;
  logic a_ram_rd;
  logic b_ram_rd;
  logic take_a;
  logic emit;
  logic pair_load;
  logic pair_end;

  assign stream_start = state_q == ST_PASS_START;
  assign x_rd_en = {a_ram_rd && bank_q, a_ram_rd && !bank_q};
  assign y_rd_en = {b_ram_rd && bank_q, b_ram_rd && !bank_q};

  jv_huff_build_stream #(
      .DATA_W(ELEM_W),
      .ADDR_W(HALF_AW)
  ) u_stream_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (stream_start),
      .count_i     (wr_x_q[HALF_AW:0]),
      .rd_en_o     (a_ram_rd),
      .rd_addr_o   (x_rd_addr),
      .rd_data_i   (x_rd_data[bank_q]),
      .head_valid_o(a_valid),
      .head_o      (a_head),
      .pop_i       (emit && take_a)
  );

  jv_huff_build_stream #(
      .DATA_W(ELEM_W),
      .ADDR_W(HALF_AW)
  ) u_stream_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (stream_start),
      .count_i     (wr_y_q[HALF_AW:0]),
      .rd_en_o     (b_ram_rd),
      .rd_addr_o   (y_rd_addr),
      .rd_data_i   (y_rd_data[bank_q]),
      .head_valid_o(b_valid),
      .head_o      (b_head),
      .pop_i       (emit && !take_a)
  );

  // run a holds the earlier leaves, so it wins a tie
  always_comb begin
    take_a = rem_a_q != '0 && (rem_b_q == '0 || a_head.weight <= b_head.weight);
    if (rem_a_q != '0 && rem_b_q != '0) begin
      emit = a_valid && b_valid;
    end else if (rem_a_q != '0) begin
      emit = a_valid;
    end else begin
      emit = rem_b_q != '0 && b_valid;
    end
    emit = emit && state_q == ST_PASS;
  end

  assign pair_load = state_q == ST_PASS && rem_a_q == '0 && rem_b_q == '0;
  assign pair_end = emit && rem_a_q + rem_b_q == POS_W'(1);
  assign next_a = pair_left_q > run_q ? run_q : pair_left_q;
  assign after_a = pair_left_q - next_a;
  assign next_b = after_a > run_q ? run_q : after_a;

  // pairing of the sorted leaves on the last pass
  logic prev_valid_q;
  logic [LEAF_W-1:0] prev_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      table_q <= TBL_DC_LUMA;
      leaves_q <= '0;
      rd_active_q <= 1'b0;
      rd_symbol_q <= '0;
      ret_symbol_q <= '0;
      ret_done_q <= 1'b0;
      arrival_valid_q <= 1'b0;
      arrival_q <= '0;
      held_valid_q <= 1'b0;
      held_q <= '0;
      second_pend_q <= 1'b0;
      second_q <= '0;
      pair_side_q <= 1'b0;
      bank_q <= 1'b0;
      wr_x_q <= '0;
      wr_y_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
      out_to_y_q <= 1'b0;
      out_leaf_q <= 1'b0;
      run_q <= '0;
      final_q <= 1'b0;
      pair_left_q <= '0;
      rem_a_q <= '0;
      rem_b_q <= '0;
      out_side_q <= 1'b0;
      out_pos_q <= '0;
      prev_valid_q <= 1'b0;
      prev_weight_q <= '0;
    end else begin
      out_valid_q <= 1'b0;
      arrival_valid_q <= 1'b0;

      if (out_valid_q) begin
        if (out_leaf_q) begin
          out_pos_q <= out_pos_q + 1'b1;
          prev_valid_q <= !prev_valid_q;
          prev_weight_q <= out_q.weight;
        end else if (out_to_y_q) begin
          wr_y_q <= wr_y_q + 1'b1;
        end else begin
          wr_x_q <= wr_x_q + 1'b1;
        end
      end

      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_READ;
            table_q <= table_i;
            leaves_q <= leaves_i;
            rd_active_q <= 1'b1;
            rd_symbol_q <= '0;
            ret_symbol_q <= '0;
            ret_done_q <= 1'b0;
            held_valid_q <= 1'b1;
            held_q <= '0;
            pair_side_q <= 1'b0;
            bank_q <= 1'b1;
            wr_x_q <= '0;
            wr_y_q <= '0;
            out_leaf_q <= 1'b0;
            run_q <= POS_W'(2);
          end
        end

        ST_READ: begin
          if (rd_take) begin
            rd_symbol_q <= rd_next;
            if (rd_last) begin
              rd_active_q <= 1'b0;
            end
          end

          if (hist_rd_count_valid_i) begin
            arrival_valid_q <= 1'b1;
            arrival_q <= '{weight: LEAF_W'(hist_rd_count_i) + 1'b1, symbol: ret_symbol_q};
            ret_symbol_q <= ret_next;
            ret_done_q <= ret_last;
          end

          if (second_pend_q) begin
            second_pend_q <= 1'b0;
            out_valid_q <= 1'b1;
            out_q <= second_q;
            out_to_y_q <= pair_side_q;
            pair_side_q <= !pair_side_q;
          end

          if (arrival_valid_q) begin
            if (!held_valid_q) begin
              held_valid_q <= 1'b1;
              held_q <= arrival_q;
            end else begin
              held_valid_q <= 1'b0;
              out_valid_q <= 1'b1;
              out_q <= held_first ? held_q : arrival_q;
              out_to_y_q <= pair_side_q;
              second_pend_q <= 1'b1;
              second_q <= held_first ? arrival_q : held_q;
            end
          end

          // an odd leaf count leaves a run of one
          if (ret_done_q && !arrival_valid_q && !second_pend_q) begin
            state_q <= ST_FLUSH;
            if (held_valid_q) begin
              held_valid_q <= 1'b0;
              out_valid_q <= 1'b1;
              out_q <= held_q;
              out_to_y_q <= pair_side_q;
            end
          end
        end

        ST_FLUSH: begin
          if (!out_valid_q) begin
            state_q <= ST_PASS_START;
          end
        end

        ST_PASS_START: begin
          state_q <= ST_PASS;
          bank_q <= !bank_q;
          wr_x_q <= '0;
          wr_y_q <= '0;
          final_q <= {run_q, 1'b0} >= {1'b0, leaves_q};
          pair_left_q <= leaves_q;
          rem_a_q <= '0;
          rem_b_q <= '0;
          out_side_q <= 1'b0;
          out_pos_q <= '0;
          prev_valid_q <= 1'b0;
        end

        ST_PASS: begin
          if (pair_load) begin
            rem_a_q <= next_a;
            rem_b_q <= next_b;
            pair_left_q <= after_a - next_b;
          end
          if (emit) begin
            out_valid_q <= 1'b1;
            out_q <= take_a ? a_head : b_head;
            out_to_y_q <= out_side_q;
            out_leaf_q <= final_q;
            if (take_a) begin
              rem_a_q <= rem_a_q - 1'b1;
            end else begin
              rem_b_q <= rem_b_q - 1'b1;
            end
            if (pair_end) begin
              rem_a_q <= next_a;
              rem_b_q <= next_b;
              pair_left_q <= after_a - next_b;
              out_side_q <= !out_side_q;
              if (pair_left_q == '0) begin
                state_q <= ST_PASS_END;
              end
            end
          end
        end

        ST_PASS_END: begin
          if (!out_valid_q) begin
            out_leaf_q <= 1'b0;
            if (final_q) begin
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_PASS_START;
              run_q   <= {run_q[POS_W-2:0], 1'b0};
            end
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // the last pass writes the sorted leaves and pairs them into the packages of list 15
  assign leaf_wr_en_o = out_valid_q && out_leaf_q;
  assign leaf_wr_addr_o = out_pos_q;
  assign leaf_wr_data_o = out_q;
  assign pkg_wr_en_o = leaf_wr_en_o && prev_valid_q;
  assign pkg_wr_addr_o = {1'b0, out_pos_q[SYM_W-1:1]};
  assign pkg_wr_data_o = PKG_W'(prev_weight_q) + PKG_W'(out_q.weight);

  assign done_o = state_q == ST_PASS_END && !out_valid_q && final_q;

  `JV_ASSERT_HS(hist_rd_hs_a, hist_rd_valid_o, hist_rd_ready_i, {hist_rd_table_o, hist_rd_symbol_o,
                                                                 hist_rd_clear_o})
  `JV_ASSERT_NEVER(sort_count_unexpected_a, hist_rd_count_valid_i && state_q != ST_READ)
  `JV_ASSERT_NEVER(sort_order_a, leaf_wr_en_o && out_pos_q != '0 && out_q.weight < prev_weight_q)
  `JV_ASSERT_NEVER(sort_run_overflow_a,
                   wr_x_q > POS_W'(2 ** HALF_AW) || wr_y_q > POS_W'(2 ** HALF_AW))
  `JV_ASSERT_NEVER(sort_start_busy_a, start_i && state_q != ST_IDLE)

endmodule

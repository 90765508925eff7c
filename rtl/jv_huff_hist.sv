`include "jv_assert.svh"

module jv_huff_hist
  import jv_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sweep_valid_i,
    input  logic      [           7:0] sweep_index_i,
    input  logic                       hist_valid_i,
    output logic                       hist_ready_o,
    input  jv_table_e                  hist_table_i,
    input  logic      [     SYM_W-1:0] hist_symbol_i,
    input  logic                       swap_i,
    input  logic                       rd_valid_i,
    output logic                       rd_ready_o,
    input  jv_table_e                  rd_table_i,
    input  logic      [     SYM_W-1:0] rd_symbol_i,
    input  logic                       rd_clear_i,
    output logic                       rd_count_valid_o,
    output logic      [HIST_CNT_W-1:0] rd_count_o
);

  // per bank one ram for each AC table and one shared by both DC tables and the side table
  localparam int unsigned NUM_RAMS = 3;
  localparam int unsigned RAM_AC_LUMA = 0;
  localparam int unsigned RAM_AC_CHROMA = 1;
  localparam int unsigned RAM_SMALL = 2;
  localparam logic [HIST_CNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic             bank;
    logic [1:0]       ram;
    logic [SYM_W-1:0] addr;
  } key_t;

  function automatic key_t locate(logic bank, jv_table_e table_id, logic [SYM_W-1:0] symbol);
    key_t key;
    key.bank = bank;
    case (table_id)
      TBL_AC_LUMA: begin
        key.ram  = 2'(RAM_AC_LUMA);
        key.addr = symbol;
      end
      TBL_AC_CHROMA: begin
        key.ram  = 2'(RAM_AC_CHROMA);
        key.addr = symbol;
      end
      TBL_DC_LUMA: begin
        key.ram  = 2'(RAM_SMALL);
        key.addr = {4'b0000, symbol[3:0]};
      end
      TBL_DC_CHROMA: begin
        key.ram  = 2'(RAM_SMALL);
        key.addr = {4'b0001, symbol[3:0]};
      end
      default: begin
        key.ram  = 2'(RAM_SMALL);
        key.addr = {2'b01, symbol[5:0]};
      end
    endcase
    return key;
  endfunction

  function automatic logic in_alphabet(jv_table_e table_id, logic [SYM_W-1:0] symbol);
    logic member;
    case (table_id)
      TBL_AC_LUMA, TBL_AC_CHROMA: begin
        member = symbol == 8'h00 || symbol == 8'hF0 || (symbol[3:0] != 4'h0 && symbol[3:0] <= 4'hA);
      end
      TBL_DC_LUMA, TBL_DC_CHROMA: member = symbol < SYM_W'(DC_SYMS);
      default: member = symbol < SYM_W'(SIDE_SYMS);
    endcase
    return member;
  endfunction

  // reset sweep
  logic swept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= 1'b0;
    end else if (sweep_valid_i && sweep_index_i == SWEEP_W'(SWEEP_LEN - 1)) begin
      swept_q <= 1'b1;
    end
  end

  // counting pipeline, read, forward, write
  logic count_bank_q;
  logic ev_take;
  key_t ev_key;
  logic s1_valid_q;
  key_t s1_key_q;
  logic s2_valid_q;
  key_t s2_key_q;
  logic [HIST_CNT_W-1:0] s2_count_q;
  logic [HIST_CNT_W-1:0] s2_next;
  logic last_valid_q;
  key_t last_key_q;
  logic [HIST_CNT_W-1:0] last_count_q;
  logic [HIST_CNT_W-1:0] s1_ram_count;
  logic [HIST_CNT_W-1:0] s1_count;

  assign hist_ready_o = swept_q;
  assign ev_take = hist_valid_i && hist_ready_o && in_alphabet(hist_table_i, hist_symbol_i);
  assign ev_key = locate(count_bank_q, hist_table_i, hist_symbol_i);
  assign s2_next = s2_count_q == COUNT_MAX ? COUNT_MAX : s2_count_q + 1'b1;

  // builder reads of the held bank
  logic rd_take;
  key_t rd_key;
  logic r1_valid_q;
  logic r1_bank_q;
  logic [1:0] r1_ram_q;
  logic [HIST_CNT_W-1:0] r1_count;
  logic r2_valid_q;
  logic [HIST_CNT_W-1:0] r2_count_q;
  logic held_busy;

  // an event counted before the swap still writes the bank that is now held
  assign held_busy = (s1_valid_q && s1_key_q.bank != count_bank_q)
      || (s2_valid_q && s2_key_q.bank != count_bank_q);
  assign rd_ready_o = swept_q && !held_busy;
  assign rd_take = rd_valid_i && rd_ready_o;
  assign rd_key = locate(!count_bank_q, rd_table_i, rd_symbol_i);

  // rams
  logic [1:0][NUM_RAMS-1:0] wr_en;
  logic [1:0][NUM_RAMS-1:0][SYM_W-1:0] wr_addr;
  logic [1:0][NUM_RAMS-1:0][HIST_CNT_W-1:0] wr_data;
  logic [1:0][NUM_RAMS-1:0] rd_en;
  logic [1:0][NUM_RAMS-1:0][SYM_W-1:0] rd_addr;
  logic [1:0][NUM_RAMS-1:0][HIST_CNT_W-1:0] rd_data;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < NUM_RAMS; r++) begin
        wr_en[b][r]   = 1'b0;
        wr_addr[b][r] = s2_key_q.addr;
        wr_data[b][r] = s2_next;
        rd_en[b][r]   = 1'b0;
        rd_addr[b][r] = ev_key.addr;

        if (sweep_valid_i && !swept_q) begin
          wr_en[b][r]   = r != RAM_SMALL || !sweep_index_i[SYM_W-1];
          wr_addr[b][r] = sweep_index_i;
          wr_data[b][r] = '0;
        end else if (s2_valid_q && s2_key_q.bank == 1'(b) && s2_key_q.ram == 2'(r)) begin
          wr_en[b][r] = 1'b1;
        end else if (rd_take && rd_clear_i && rd_key.bank == 1'(b) && rd_key.ram == 2'(r)) begin
          wr_en[b][r]   = 1'b1;
          wr_addr[b][r] = rd_key.addr;
          wr_data[b][r] = '0;
        end

        if (ev_take && ev_key.bank == 1'(b) && ev_key.ram == 2'(r)) begin
          rd_en[b][r] = 1'b1;
        end else if (rd_take && rd_key.bank == 1'(b) && rd_key.ram == 2'(r)) begin
          rd_en[b][r]   = 1'b1;
          rd_addr[b][r] = rd_key.addr;
        end
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram
      localparam int unsigned DEPTH = r == RAM_SMALL ? HIST_DEPTH / 2 : HIST_DEPTH;
      localparam int unsigned AW = $clog2(DEPTH);

      jv_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(HIST_CNT_W)
      ) u_ram (
          .clk_i    (clk_i),
          .wr_en_i  (wr_en[b][r]),
          .wr_addr_i(wr_addr[b][r][AW-1:0]),
          .wr_data_i(wr_data[b][r]),
          .rd_en_i  (rd_en[b][r]),
          .rd_addr_i(rd_addr[b][r][AW-1:0]),
          .rd_data_o(rd_data[b][r])
      );
    end
  end

  assign s1_ram_count = rd_data[s1_key_q.bank][s1_key_q.ram];
  assign r1_count = rd_data[r1_bank_q][r1_ram_q];

  // the ram misses the write of this cycle and of the cycle before
  always_comb begin
    if (s2_valid_q && s2_key_q == s1_key_q) begin
      s1_count = s2_next;
    end else if (last_valid_q && last_key_q == s1_key_q) begin
      s1_count = last_count_q;
    end else begin
      s1_count = s1_ram_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_bank_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_key_q <= '0;
      s2_valid_q <= 1'b0;
      s2_key_q <= '0;
      s2_count_q <= '0;
      last_valid_q <= 1'b0;
      last_key_q <= '0;
      last_count_q <= '0;
      r1_valid_q <= 1'b0;
      r1_bank_q <= 1'b0;
      r1_ram_q <= '0;
      r2_valid_q <= 1'b0;
      r2_count_q <= '0;
    end else begin
      if (swap_i) begin
        count_bank_q <= !count_bank_q;
      end

      s1_valid_q <= ev_take;
      if (ev_take) begin
        s1_key_q <= ev_key;
      end

      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_key_q   <= s1_key_q;
        s2_count_q <= s1_count;
      end

      last_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        last_key_q   <= s2_key_q;
        last_count_q <= s2_next;
      end

      r1_valid_q <= rd_take;
      if (rd_take) begin
        r1_bank_q <= rd_key.bank;
        r1_ram_q  <= rd_key.ram;
      end

      r2_valid_q <= r1_valid_q;
      if (r1_valid_q) begin
        r2_count_q <= r1_count;
      end
    end
  end

  assign rd_count_valid_o = r2_valid_q;
  assign rd_count_o = r2_count_q;

  `JV_ASSERT_HS(hist_event_hs_a, hist_valid_i, hist_ready_o, {hist_table_i, hist_symbol_i})
  `JV_ASSERT_HS(hist_read_hs_a, rd_valid_i, rd_ready_o, {rd_table_i, rd_symbol_i, rd_clear_i})
  `JV_ASSERT_NEVER(hist_write_clash_a,
                   s2_valid_q && rd_take && rd_clear_i && rd_key.bank == s2_key_q.bank)
  `JV_ASSERT_NEVER(hist_wrap_a, s2_valid_q && s2_next == '0)
  `JV_ASSERT_NEVER(hist_sweep_traffic_a, sweep_valid_i && (s1_valid_q || s2_valid_q || r1_valid_q))

endmodule

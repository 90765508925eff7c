`include "jv_assert.svh"

module jv_md_lanes
  import jv_pkg::*;
  import jv_sym_pkg::*;
#(
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned INFO_W = 1,
    localparam int unsigned PTR_W  = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                col_valid_i,
    input  logic      [           7:0][ COEF_W-1:0]             col_i,
    input  logic      [           2:0]                          col_u_i,
    input  logic                                                col_chroma_i,
    input  logic      [    INFO_W-1:0]                          col_info_i,
    output logic                                                entry_ready_o,
    output logic                                                entry_first_o,
    output logic      [    INFO_W-1:0]                          entry_info_o,
    input  logic                                                step_i,
    output logic                                                block_end_o,
    input  logic      [    SIZE_W-1:0]                          lane_dc_size_i,
    output logic      [ LEN_LANES-1:0]                          len_rd_valid_o,
    output jv_table_e [ LEN_LANES-1:0]                          len_rd_table_o,
    output logic      [ LEN_LANES-1:0][  SYM_W-1:0]             len_rd_symbol_o,
    input  logic      [ LEN_LANES-1:0][ CLEN_W-1:0]             len_rd_len_i,
    input  logic      [           1:0][DC_SYMS-1:0][CLEN_W-1:0] dc_len_i,
    input  logic      [           1:0][ CLEN_W-1:0]             eob_len_i,
    input  logic      [           1:0][ CLEN_W-1:0]             zrl_len_i,
    output logic                                                fallback_valid_o,
    output logic      [MCU_BITS_W-1:0]                          fallback_bits_o,
    output logic                                                total_valid_o,
    output logic      [MCU_BITS_W-1:0]                          total_o,
    output logic                                                busy_o
);

  localparam int unsigned GROUPS = BLOCK_COEFS / LEN_LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned LANE_W = $clog2(LEN_LANES);
  localparam logic [2:0] LAST_U = 3'd7;
  // a lane's size and three zrl codes, and four lanes with the dc and eob codes, fit these
  // widths at the largest length a lane can return
  localparam int unsigned LANE_BITS_W = CLEN_W + 2;
  localparam int unsigned GROUP_BITS_W = LANE_BITS_W + 2;

  function automatic logic [PTR_W-1:0] next_entry(logic [PTR_W-1:0] entry);
    return entry == PTR_W'(DEPTH - 1) ? '0 : entry + 1'b1;
  endfunction

  // column sizes
  logic [7:0][SIZE_W-1:0] column_size;

  always_comb begin
    for (int v = 0; v < 8; v++) begin
      column_size[v] = value_size(DIFF_W'($signed(col_i[v])));
    end
  end

  // block buffer, sizes by zigzag position
  logic [SIZE_W-1:0] size_q[DEPTH][BLOCK_COEFS];
  logic chroma_q[DEPTH];
  logic [INFO_W-1:0] info_q[DEPTH];
  logic [DEPTH-1:0] full_q;
  logic [PTR_W-1:0] rx_entry_q;
  logic rx_block_end;
  logic [PTR_W-1:0] count_entry_q;
  logic count_block_end;

  assign rx_block_end = col_valid_i && col_u_i == LAST_U;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_entry_q <= '0;
      full_q <= '0;
    end else begin
      if (rx_block_end) begin
        rx_entry_q <= next_entry(rx_entry_q);
        full_q[rx_entry_q] <= 1'b1;
      end
      if (count_block_end) begin
        full_q[count_entry_q] <= 1'b0;
      end
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic write;

    assign write = col_valid_i && rx_entry_q == PTR_W'(e);

    for (genvar z = 1; z < BLOCK_COEFS; z++) begin : g_position
      always_ff @(posedge clk_i) begin
        if (write && col_u_i == 3'(ZIGZAG[z] % 8)) begin
          size_q[e][z] <= column_size[ZIGZAG[z]/8];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chroma_q[e] <= 1'b0;
        info_q[e]   <= '0;
      end else if (write && col_u_i == '0) begin
        chroma_q[e] <= col_chroma_i;
        info_q[e]   <= col_info_i;
      end
    end
  end

  // current entry
  logic [BLOCK_COEFS-1:0][SIZE_W-1:0] sizes;
  logic [BLOCK_COEFS-1:0] nonzero;
  logic [GROUPS-1:0] group_mask;

  always_comb begin
    sizes[0] = '0;
    for (int z = 1; z < BLOCK_COEFS; z++) begin
      sizes[z] = size_q[count_entry_q][z];
    end
  end

  always_comb begin
    for (int z = 0; z < BLOCK_COEFS; z++) begin
      nonzero[z] = sizes[z] != '0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_mask[g] = |nonzero[g*LEN_LANES+:LEN_LANES];
    end
  end

  // group walk, the runs and bit counts of a group follow in the next stages
  logic fresh_q;
  logic [GROUPS-1:0] groups_left_q;
  logic [POS_W-1:0] last_pos_q;
  logic [GROUPS-1:0] groups;
  logic [GROUP_W-1:0] group;
  logic [GROUPS-1:0] groups_next;
  logic [POS_W-1:0] last_pos;
  logic [POS_W-1:0] group_last_pos;
  logic [LEN_LANES-1:0][SIZE_W-1:0] group_sizes;

  assign groups = fresh_q ? group_mask : groups_left_q;
  assign group = GROUP_W'(lowest_one(BLOCK_COEFS'(groups)));
  assign groups_next = groups & ~(GROUPS'(1) << group);
  assign last_pos = fresh_q ? '0 : last_pos_q;
  assign count_block_end = step_i && groups_next == '0;

  always_comb begin
    group_last_pos = last_pos;
    for (int i = 0; i < LEN_LANES; i++) begin
      group_sizes[i] = sizes[{group, LANE_W'(i)}];
      if (nonzero[{group, LANE_W'(i)}]) begin
        group_last_pos = {group, LANE_W'(i)};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      count_entry_q <= '0;
      groups_left_q <= '0;
      last_pos_q <= '0;
    end else if (step_i) begin
      fresh_q <= count_block_end;
      groups_left_q <= groups_next;
      last_pos_q <= group_last_pos;
      if (count_block_end) begin
        count_entry_q <= next_entry(count_entry_q);
      end
    end
  end

  assign entry_ready_o = full_q[count_entry_q];
  assign entry_first_o = fresh_q;
  assign entry_info_o  = info_q[count_entry_q];
  assign block_end_o   = count_block_end;

  // group registered for the lane stage
  logic lane_step_q;
  logic lane_first_q;
  logic lane_chroma_q;
  logic lane_eob_q;
  logic [GROUP_W-1:0] lane_group_q;
  logic [POS_W-1:0] lane_prev_q;
  logic [LEN_LANES-1:0][SIZE_W-1:0] lane_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_step_q <= 1'b0;
    end else begin
      lane_step_q <= step_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      lane_first_q <= fresh_q;
      lane_chroma_q <= chroma_q[count_entry_q];
      lane_eob_q <= !nonzero[LAST_POS];
      lane_group_q <= group;
      lane_prev_q <= last_pos;
      lane_size_q <= group_sizes;
    end
  end

  // runs, symbols and side bits of each lane
  logic [LEN_LANES-1:0] lane_valid;
  logic [LEN_LANES-1:0][SYM_W-1:0] lane_symbol;
  logic [LEN_LANES-1:0][LANE_BITS_W-1:0] lane_side;

  always_comb begin
    logic [POS_W-1:0] prev;
    prev = lane_prev_q;
    for (int i = 0; i < LEN_LANES; i++) begin
      logic [POS_W-1:0] position;
      logic [POS_W-1:0] run;
      position = {lane_group_q, LANE_W'(i)};
      run = position - prev - 1'b1;
      lane_valid[i] = lane_size_q[i] != '0;
      lane_symbol[i] = {run[3:0], lane_size_q[i]};
      lane_side[i] = LANE_BITS_W'(lane_size_q[i]);
      if (run[4]) begin
        lane_side[i] = lane_side[i] + LANE_BITS_W'(zrl_len_i[lane_chroma_q]);
      end
      if (run[5]) begin
        lane_side[i] = lane_side[i] + LANE_BITS_W'({zrl_len_i[lane_chroma_q], 1'b0});
      end
      if (!lane_valid[i]) begin
        lane_side[i] = '0;
      end
      prev = lane_valid[i] ? position : prev;
    end
  end

  // dc code bits of the first group
  logic [LANE_BITS_W-1:0] dc_bits;

  assign dc_bits = LANE_BITS_W'(dc_len_i[lane_chroma_q][lane_dc_size_i]) +
      LANE_BITS_W'(lane_dc_size_i);

  // length look-up
  logic [LEN_LANES-1:0] rd_valid_q;
  jv_table_e [LEN_LANES-1:0] rd_table_q;
  logic [LEN_LANES-1:0][SYM_W-1:0] rd_symbol_q;
  logic issue_valid_q;
  logic issue_first_q;
  logic issue_eob_q;
  logic [LEN_LANES-1:0][LANE_BITS_W-1:0] issue_side_q;
  logic [LANE_BITS_W-1:0] issue_dc_bits_q;
  logic [CLEN_W-1:0] issue_eob_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      issue_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= lane_step_q ? lane_valid : '0;
      issue_valid_q <= lane_step_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_step_q) begin
      for (int i = 0; i < LEN_LANES; i++) begin
        rd_table_q[i] <= lane_chroma_q ? TBL_AC_CHROMA : TBL_AC_LUMA;
      end
      rd_symbol_q <= lane_symbol;
      issue_first_q <= lane_first_q;
      issue_eob_q <= lane_eob_q;
      issue_side_q <= lane_side;
      issue_dc_bits_q <= dc_bits;
      issue_eob_len_q <= eob_len_i[lane_chroma_q];
    end
  end

  assign len_rd_valid_o  = rd_valid_q;
  assign len_rd_table_o  = rd_table_q;
  assign len_rd_symbol_o = rd_symbol_q;

  // side bits of the group, with dc and eob bits on the first group of a block
  logic [LANE_BITS_W-1:0] head_bits;
  logic [LANE_BITS_W-1:0] fallback_bits;
  logic [1:0][GROUP_BITS_W-1:0] pair_bits;
  logic [GROUP_BITS_W-1:0] side_bits;

  always_comb begin
    head_bits = '0;
    fallback_bits = '0;
    if (issue_first_q) begin
      head_bits = issue_dc_bits_q + (issue_eob_q ? LANE_BITS_W'(issue_eob_len_q) : '0);
      fallback_bits = issue_dc_bits_q + LANE_BITS_W'(issue_eob_len_q);
    end
    for (int i = 0; i < 2; i++) begin
      pair_bits[i] = GROUP_BITS_W'(issue_side_q[2*i]) + GROUP_BITS_W'(issue_side_q[2*i+1]);
    end
    side_bits = pair_bits[0] + pair_bits[1] + GROUP_BITS_W'(head_bits);
  end

  // align the side bits with the returned lengths
  logic [LEN_LAT-1:0] delay_valid_q;
  logic [LEN_LAT-1:0][LEN_LANES-1:0] delay_lanes_q;
  logic [LEN_LAT-1:0][GROUP_BITS_W-1:0] delay_side_q;
  logic [LANE_BITS_W-1:0] delay_fallback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q[0] <= issue_valid_q;
      for (int i = 1; i < LEN_LAT; i++) begin
        delay_valid_q[i] <= delay_valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delay_lanes_q[0] <= rd_valid_q;
    delay_side_q[0]  <= side_bits;
    delay_fallback_q <= fallback_bits;
    for (int i = 1; i < LEN_LAT; i++) begin
      delay_lanes_q[i] <= delay_lanes_q[i-1];
      delay_side_q[i]  <= delay_side_q[i-1];
    end
  end

  assign fallback_valid_o = delay_valid_q[0];
  assign fallback_bits_o  = MCU_BITS_W'(delay_fallback_q);

  // group total
  logic [MCU_BITS_W-1:0] group_bits;
  logic total_valid_q;
  logic [MCU_BITS_W-1:0] total_q;

  always_comb begin
    group_bits = MCU_BITS_W'(delay_side_q[LEN_LAT-1]);
    for (int i = 0; i < LEN_LANES; i++) begin
      if (delay_lanes_q[LEN_LAT-1][i]) begin
        group_bits = group_bits + MCU_BITS_W'(len_rd_len_i[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_valid_q <= 1'b0;
    end else begin
      total_valid_q <= delay_valid_q[LEN_LAT-1];
    end
  end

  always_ff @(posedge clk_i) begin
    total_q <= group_bits;
  end

  assign total_valid_o = total_valid_q;
  assign total_o = total_q;
  assign busy_o = lane_step_q || issue_valid_q || |delay_valid_q || total_valid_q;

  // checks
  `JV_ASSERT_NEVER(rx_overrun_a, col_valid_i && col_u_i == '0 && full_q[rx_entry_q])
  `JV_ASSERT_NEVER(entry_order_a, full_q != '0 && !full_q[count_entry_q])
  `JV_ASSERT(column_order_a, col_valid_i && col_u_i != LAST_U |=> col_valid_i && col_u_i == $past
                             (col_u_i) + 1'b1)
  `JV_ASSERT_NEVER(step_empty_a, step_i && !full_q[count_entry_q])
  `JV_ASSERT_NEVER(dc_range_a, lane_step_q && lane_first_q && lane_dc_size_i >= SIZE_W'(DC_SYMS))

endmodule

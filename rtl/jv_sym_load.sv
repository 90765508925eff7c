`include "jv_assert.svh"

module jv_sym_load
  import jv_pkg::*;
  import jv_sym_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  jv_chroma_e                              chroma_i,
    input  logic                                    link_i,
    input  logic                                    mcu_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the slot index is implied by the reader's turn
    input  jv_mcu_info_t                            mcu_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    mcu_done_o,
    input  logic                                    drop_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // a dropped MB needs only its position flags
    input  jv_mcu_info_t                            drop_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    drop_ready_o,
    output logic                                    rd_en_o,
    output logic           [BLK_W+2:0]              rd_addr_o,
    input  logic           [      7:0][ COEF_W-1:0] rd_data_i,
    input  logic           [      1:0]              entry_full_i,
    output logic                                    wr_valid_o,
    output logic                                    wr_entry_o,
    output logic           [      2:0]              wr_u_o,
    output logic           [      7:0][ SIZE_W-1:0] wr_size_o,
    output logic           [      7:0][VALUE_W-1:0] wr_bits_o,
    output logic                                    wr_meta_o,
    output jv_block_meta_t                          wr_meta_data_o,
    output logic                                    wr_done_o
);

  localparam logic [2:0] LAST_U = 3'd7;

  typedef enum logic [1:0] {
    L_IDLE,
    L_READ,
    L_DRAIN
  } load_state_e;

  // walk the blocks of one mcu
  load_state_e state_q;
  jv_mcu_kind_e kind_q;
  logic last_in_row_q;
  logic last_in_slice_q;
  logic last_in_frame_q;
  logic [MCU_W-1:0] mcu_y_q;
  logic dflt_set_q;
  logic [BLK_W-1:0] block_q;
  logic [2:0] u_q;
  logic entry_q;
  jv_side_t side_q;
  logic [SIDE_IDX_W-1:0] side_last_q;
  logic skip;
  logic [BLK_W-1:0] last_block;
  logic no_data;
  logic dc_only;
  logic block_last_u;
  logic issue;
  logic issue_last;
  logic issue_drop;

  // a skip MB is its side symbols alone, carried by one empty block
  assign skip = link_i && kind_q != MCU_ABORT && side_q.mb_type == MB_SKIP;
  assign last_block = kind_q == MCU_ABORT || skip ? '0 : blocks_per_mcu(chroma_i) - 1'b1;
  assign no_data = kind_q == MCU_FILL || kind_q == MCU_ABORT || skip;
  assign dc_only = kind_q != MCU_CODED || (link_i && side_q.mb_type inside {MB_SKIP, MB_FALLBACK});
  assign block_last_u = dc_only || u_q == LAST_U;
  assign issue = state_q == L_READ && (u_q != '0 || !entry_full_i[entry_q]);
  assign issue_last = issue && block_last_u && block_q == last_block;

  // a dropped MB holds no slot and becomes one empty block, taken only while no slot waits
  assign drop_ready_o = state_q == L_IDLE && !mcu_valid_i && !entry_full_i[entry_q];
  assign issue_drop = drop_valid_i && drop_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= L_IDLE;
      block_q <= '0;
      u_q <= '0;
      entry_q <= 1'b0;
    end else begin
      if (issue_drop) begin
        entry_q <= !entry_q;
      end
      unique case (state_q)
        L_IDLE: begin
          if (mcu_valid_i) begin
            state_q <= L_READ;
            block_q <= '0;
            u_q <= '0;
          end
        end
        L_READ: begin
          if (issue) begin
            u_q <= u_q + 1'b1;
            if (block_last_u) begin
              u_q <= '0;
              block_q <= block_q + 1'b1;
              entry_q <= !entry_q;
            end
            if (issue_last) begin
              state_q <= L_DRAIN;
            end
          end
        end
        L_DRAIN: begin
          if (mcu_done_o) begin
            state_q <= L_IDLE;
          end
        end
        default: state_q <= L_IDLE;
      endcase
    end
  end

  // side information, a fill or fallback commit is a fallback MB whatever its type says
  jv_side_t side;
  logic [SIDE_IDX_W-1:0] side_last;

  always_comb begin
    side = '0;
    side.mb_type = mcu_i.kind == MCU_CODED ? mcu_i.mb_type : MB_FALLBACK;
    side.mvd_x_size = value_size(DIFF_W'(mcu_i.mvd_x));
    side.mvd_x_bits = MVD_W'(value_bits(DIFF_W'(mcu_i.mvd_x), side.mvd_x_size));
    side.mvd_y_size = value_size(DIFF_W'(mcu_i.mvd_y));
    side.mvd_y_bits = MVD_W'(value_bits(DIFF_W'(mcu_i.mvd_y), side.mvd_y_size));
    side.modes = mcu_i.modes;
    unique case (side.mb_type)
      MB_INTER: side_last = SIDE_IDX_W'(2);
      MB_INTRA: side_last = SIDE_IDX_W'(LUMA_BLOCKS);
      default:  side_last = '0;
    endcase
  end

  // a link slice closes like a row, without a marker
  always_ff @(posedge clk_i) begin
    if (state_q == L_IDLE && mcu_valid_i) begin
      kind_q <= mcu_i.kind;
      last_in_row_q <= link_i ? mcu_i.last_in_slice : mcu_i.last_in_row;
      last_in_slice_q <= mcu_i.last_in_slice;
      last_in_frame_q <= mcu_i.last_in_frame;
      mcu_y_q <= mcu_i.mcu_y;
      dflt_set_q <= mcu_i.dflt_set;
      side_q <= side;
      side_last_q <= side_last;
    end
  end

  assign rd_en_o   = issue && !no_data;
  assign rd_addr_o = {block_q, u_q};

  // read data stage
  logic data_valid_q;
  logic data_mcu_last_q;
  logic data_first_q;
  logic data_last_q;
  logic data_entry_q;
  logic [2:0] data_u_q;
  logic data_no_data_q;
  jv_comp_e data_comp_q;
  jv_block_meta_t data_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_mcu_last_q <= 1'b0;
    end else begin
      data_valid_q <= issue || issue_drop;
      data_mcu_last_q <= issue_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_drop) begin
      data_first_q <= 1'b1;
      data_last_q <= 1'b1;
      data_entry_q <= entry_q;
      data_u_q <= '0;
      data_no_data_q <= 1'b1;
      data_comp_q <= COMP_Y;
      data_meta_q <= '{
          frame_abort: 1'b0,
          drop: 1'b1,
          mcu_y: drop_i.mcu_y,
          dflt_set: drop_i.dflt_set,
          chroma: 1'b0,
          dc_only: 1'b1,
          last_block: 1'b1,
          last_in_row: drop_i.last_in_slice,
          last_in_slice: drop_i.last_in_slice,
          last_in_frame: drop_i.last_in_frame,
          side_first: 1'b0,
          side_only: 1'b0,
          side_last: '0,
          side: '0
      };
    end else if (issue) begin
      data_first_q <= u_q == '0;
      data_last_q <= block_last_u;
      data_entry_q <= entry_q;
      data_u_q <= u_q;
      data_no_data_q <= no_data;
      data_comp_q <= block_comp(chroma_i, block_q);
      data_meta_q <= '{
          frame_abort: kind_q == MCU_ABORT,
          drop: 1'b0,
          mcu_y: mcu_y_q,
          dflt_set: dflt_set_q,
          chroma: block_is_chroma(chroma_i, block_q),
          dc_only: dc_only,
          last_block: block_q == last_block,
          last_in_row: last_in_row_q,
          last_in_slice: last_in_slice_q,
          last_in_frame: last_in_frame_q,
          side_first: link_i && kind_q != MCU_ABORT && block_q == '0,
          side_only: skip,
          side_last: side_last_q,
          side: side_q
      };
    end
  end

  // dc predictors, cleared at every row start, and unused by link MBs, which code q(0) itself
  logic [NUM_COMPONENTS-1:0][COEF_W-1:0] pred_q;
  logic [COEF_W-1:0] pred;
  logic dc_write;
  logic signed [DIFF_W-1:0] dc_diff;
  logic [SIZE_W-1:0] dc_size;

  assign pred = link_i ? '0 : pred_q[data_comp_q];
  assign dc_write = data_valid_q && data_first_q && data_u_q == '0 && !data_no_data_q;
  assign dc_diff = DIFF_W'($signed(rd_data_i[0])) - DIFF_W'($signed(pred));
  assign dc_size = value_size(dc_diff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_q <= '0;
    end else if (state_q == L_IDLE && mcu_valid_i && mcu_i.first_in_row) begin
      pred_q <= '0;
    end else if (dc_write) begin
      pred_q[data_comp_q] <= rd_data_i[0];
    end
  end

  // column categories and appended bits
  always_comb begin
    for (int v = 0; v < 8; v++) begin
      logic signed [DIFF_W-1:0] value;
      value = DIFF_W'($signed(rd_data_i[v]));
      wr_size_o[v] = value_size(value);
      wr_bits_o[v] = value_bits(value, wr_size_o[v]);
    end
    if (data_u_q == '0) begin
      wr_size_o[0] = dc_size;
      wr_bits_o[0] = value_bits(dc_diff, dc_size);
    end
    if (data_no_data_q) begin
      wr_size_o = '0;
      wr_bits_o = '0;
    end
  end

  assign wr_valid_o = data_valid_q;
  assign wr_entry_o = data_entry_q;
  assign wr_u_o = data_u_q;
  assign wr_meta_o = data_valid_q && data_first_q;
  assign wr_meta_data_o = data_meta_q;
  assign wr_done_o = data_valid_q && data_last_q;
  assign mcu_done_o = data_valid_q && data_mcu_last_q;

  // checks
  `JV_ASSERT_NEVER(entry_overwrite_a, wr_valid_o && entry_full_i[wr_entry_o])
  `JV_ASSERT_NEVER(done_state_a, mcu_done_o && state_q != L_DRAIN)
  `JV_ASSERT(address_range_a, !rd_en_o || block_q < blocks_per_mcu(chroma_i))
  `JV_ASSERT_NEVER(drop_kind_a, drop_valid_i && drop_i.kind != MCU_DROP)
  `JV_ASSERT_NEVER(drop_link_a, drop_valid_i && !link_i)
  `JV_ASSERT_NEVER(slot_drop_a, mcu_valid_i && state_q == L_IDLE && mcu_i.kind == MCU_DROP)

endmodule

`include "jv_assert.svh"
`include "jv_fv.svh"

module jv_pack_bits_fv
  import jv_pkg::*;
#(
    localparam int unsigned GROUP_N = BS_KW,
    localparam int unsigned COUNT_W = 4,
    localparam int unsigned TALLY_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   frame_begin_i,
    input logic [FRAME_NUM_W-1:0] frame_num_i,
    input logic                   open_i,
    input logic                   room_i,

    input logic    sym_valid_i,
    input jv_sym_t sym_i,

    input logic [CODE_W-1:0] lk_code_i,
    input logic [CLEN_W-1:0] lk_len_i,
    input logic              lk_perr_i
);

  // outputs the bit count does not depend on
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         sym_ready;
  logic                         lk_valid;
  jv_table_e                    lk_table;
  logic      [  SYM_W-1:0]      lk_symbol;
  logic                         grp_valid;
  logic      [GROUP_N-1:0][7:0] grp_data;
  logic      [COUNT_W-1:0]      grp_count;
  logic                         grp_last;
  logic                         grp_eoi;
  jv_tuser_t                    grp_tuser;
  logic                         busy;
  logic                         abort;
  logic                         aborted;
  logic                         term_seen;
  logic                         slice_perr;
  logic                         slice_lost;
  logic                         mcu_done;
  logic      [       31:0]      data_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  jv_pack_bits u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_begin_i (frame_begin_i),
      .link_i        (1'b0),
      .slice_open_i  (1'b0),
      .slice_opened_i(1'b0),
      .abort_i       (1'b0),
      .frame_num_i   (frame_num_i),
      .open_i        (open_i),
      .room_i        (room_i),
      .sym_valid_i   (sym_valid_i),
      .sym_ready_o   (sym_ready),
      .sym_i         (sym_i),
      .lk_valid_o    (lk_valid),
      .lk_table_o    (lk_table),
      .lk_symbol_o   (lk_symbol),
      .lk_code_i     (lk_code_i),
      .lk_len_i      (lk_len_i),
      .lk_perr_i     (lk_perr_i),
      .grp_valid_o   (grp_valid),
      .grp_data_o    (grp_data),
      .grp_count_o   (grp_count),
      .grp_last_o    (grp_last),
      .grp_eoi_o     (grp_eoi),
      .grp_tuser_o   (grp_tuser),
      .busy_o        (busy),
      .abort_o       (abort),
      .aborted_o     (aborted),
      .term_seen_o   (term_seen),
      .slice_perr_o  (slice_perr),
      .slice_lost_o  (slice_lost),
      .pk_mcu_done_o (mcu_done),
      .pk_data_bits_o(data_bits)
  );

  // symbols taken, and those the packer drops after a parity error
  logic accept;
  logic kill;

  assign accept = sym_valid_i && sym_ready;
  assign kill   = abort || aborted;

  // a stalled symbol stays put
  logic    sym_held_q;
  jv_sym_t sym_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_held_q <= 1'b0;
    end else begin
      sym_held_q <= sym_valid_i && !sym_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    sym_last_q <= sym_i;
  end

  // mcu reports still due, one for every symbol taken that ends an mcu
  logic [3:0] reports_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reports_due_q <= '0;
    end else begin
      reports_due_q <= reports_due_q + 4'(accept && sym_i.mcu_last) - 4'(mcu_done);
    end
  end

  // expected bit accounting, two cycles behind intake where the code length returns
  typedef struct packed {
    logic              valid;
    jv_sym_kind_e      kind;
    logic [CLEN_W-1:0] extra_len;
  } shadow_t;

  shadow_t               stage1_q;
  shadow_t               stage2_q;
  logic    [        5:0] item_bits;
  logic                  item_marker;
  logic    [TALLY_W-1:0] in_bits_q;
  logic    [TALLY_W-1:0] pad_bits_q;
  logic    [TALLY_W-4:0] out_bytes_q;
  logic    [        2:0] open_q;

  assign item_marker = abort || stage2_q.kind == SK_ROW_END;
  assign item_bits = (stage2_q.kind == SK_CODE ? 6'(lk_len_i) : 6'd0) +
      (stage2_q.kind == SK_ROW_END ? 6'd0 : 6'(stage2_q.extra_len));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
    end else begin
      stage1_q.valid     <= accept && !kill && sym_i.kind != SK_ABORT;
      stage1_q.kind      <= sym_i.kind;
      stage1_q.extra_len <= sym_i.extra_len;
      stage2_q           <= stage1_q;
      stage2_q.valid     <= stage1_q.valid && !abort;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_bits_q  <= '0;
      pad_bits_q <= '0;
      open_q     <= '0;
    end else if (stage2_q.valid) begin
      if (item_marker) begin
        pad_bits_q <= pad_bits_q + (open_q != 3'd0 ? TALLY_W'(4'd8 - 4'(open_q)) : '0);
        open_q     <= '0;
      end else begin
        in_bits_q <= in_bits_q + TALLY_W'(item_bits);
        open_q    <= open_q + item_bits[2:0];
      end
    end
  end

  // payload bytes leaving, without the stuffed zeros and the marker pairs
  logic [GROUP_N:0][7:0] group_bytes;
  logic [COUNT_W-1:0] payload_bytes;
  logic skip;

  assign group_bytes = {8'hFF, grp_data};

  always_comb begin
    payload_bytes = '0;
    skip = 1'b0;
    for (int i = 0; i < GROUP_N; i++) begin
      if (skip) begin
        skip = 1'b0;
      end else if (COUNT_W'(i) < grp_count) begin
        if (group_bytes[i] != 8'hFF) begin
          payload_bytes = payload_bytes + 1'b1;
        end else begin
          skip = 1'b1;
          if (COUNT_W'(i + 1) < grp_count && group_bytes[i+1] == 8'h00) begin
            payload_bytes = payload_bytes + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_bytes_q <= '0;
    end else if (grp_valid) begin
      out_bytes_q <= out_bytes_q + (TALLY_W - 3)'(payload_bytes);
    end
  end

  // legal environment
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end
`endif

  `JV_FV_ASSUME(sym_hold_m, !sym_held_q || (sym_valid_i && sym_i == sym_last_q))
  `JV_FV_ASSUME(extra_len_m, sym_i.extra_len <= CLEN_W'(EXTRA_W))
  `JV_FV_ASSUME(code_len_m, lk_len_i != '0 && lk_len_i <= CLEN_W'(CODE_W))
  `JV_FV_ASSUME(abort_after_kill_m, !(sym_valid_i && sym_i.kind == SK_ABORT) || kill)
  `JV_FV_ASSUME(begin_idle_m,
                !frame_begin_i || (!busy && !sym_valid_i && open_q == '0 && reports_due_q == '0))

  // bits in equal payload bits out plus the open bits, once the pipeline is empty
  `JV_ASSERT(no_bit_lost_a,
             busy || in_bits_q + pad_bits_q == {out_bytes_q, 3'b0} + TALLY_W'(open_q))

  // no mcu report without a symbol that ends an mcu
  `JV_ASSERT(report_owed_a, !mcu_done || reports_due_q != '0)

  // stuffing keeps each marker byte and its follower in one group
  `JV_ASSERT(pair_whole_a, !grp_valid || grp_count == '0 || group_bytes[grp_count-1'b1] != 8'hFF)

endmodule

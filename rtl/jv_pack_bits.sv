`include "jv_assert.svh"

module jv_pack_bits
  import jv_pkg::*;
#(
    localparam int unsigned WORD_W  = 32,
    localparam int unsigned NBITS_W = 6,
    localparam int unsigned GROUP_N = BS_KW,
    localparam int unsigned COUNT_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // frame control
    input logic                   frame_begin_i,
    input logic [FRAME_NUM_W-1:0] frame_num_i,
    input logic                   open_i,
    input logic                   room_i,

    // link frames, slice open for data, the pulse that opens it and a header parity error
    input logic link_i,
    input logic slice_open_i,
    input logic slice_opened_i,
    input logic abort_i,

    // symbols
    input  logic    sym_valid_i,
    output logic    sym_ready_o,
    input  jv_sym_t sym_i,

    // code look-up
    output logic                   lk_valid_o,
    output jv_table_e              lk_table_o,
    output logic      [ SYM_W-1:0] lk_symbol_o,
    input  logic      [CODE_W-1:0] lk_code_i,
    input  logic      [CLEN_W-1:0] lk_len_i,
    input  logic                   lk_perr_i,

    // byte groups to the output
    output logic                         grp_valid_o,
    output logic      [GROUP_N-1:0][7:0] grp_data_o,
    output logic      [COUNT_W-1:0]      grp_count_o,
    output logic                         grp_last_o,
    output logic                         grp_eoi_o,
    output jv_tuser_t                    grp_tuser_o,

    // status
    output logic        busy_o,
    output logic        abort_o,
    output logic        aborted_o,
    output logic        term_seen_o,
    output logic        slice_perr_o,
    output logic        slice_lost_o,
    output logic        pk_mcu_done_o,
    output logic [31:0] pk_data_bits_o
);

  typedef struct packed {
    jv_sym_kind_e       kind;
    logic [EXTRA_W-1:0] extra;
    logic [CLEN_W-1:0]  extra_len;
    logic               mcu_last;
    logic               slice_last;
    logic               frame_last;
  } held_t;

  typedef enum logic [1:0] {
    IT_DATA,
    IT_ROW_END,
    IT_TERM
  } item_e;

  typedef struct packed {
    item_e             kind;
    logic [CODE_W-1:0] code;
    logic [CLEN_W-1:0] code_len;
    logic [CODE_W-1:0] extra;
    logic [CLEN_W-1:0] extra_len;
    logic              mcu_last;
    logic              slice_last;
    logic              frame_last;
  } split_t;

  typedef struct packed {
    item_e              kind;
    logic [WORD_W-1:0]  word;
    logic [NBITS_W-1:0] nbits;
    logic               mcu_last;
    logic               slice_last;
    logic               frame_last;
  } merged_t;

  typedef struct packed {
    logic [3:0][7:0]    data;
    logic [2:0]         count;
    logic [3:0]         marker;
    logic [3:0]         counted;
    logic [NBITS_W-1:0] nbits;
    logic               mcu_last;
    logic               last;
    logic               eoi;
    jv_tuser_t          tuser;
  } bytes_t;

  // marker second bytes
  localparam logic [7:0] MARKER = 8'hFF;
  localparam logic [7:0] RST0 = 8'hD0;
  localparam logic [7:0] EOI = 8'hD9;

  logic accept;
  logic kill;
  logic perr;
  logic perr_frame;
  logic perr_slice;
  logic dead_q;
  logic abort_q;
  logic term_q;
  logic closed_q;
  logic bubble_q;
  logic closing_q;
  logic term_now;

  logic p1_valid_q;
  held_t p1_q;
  logic p2_valid_q;
  held_t p2_q;
  logic p3_valid_q;
  split_t p3_q;
  logic p4_valid_q;
  merged_t p4_q;
  logic p5_valid_q;
  bytes_t p5_q;

  function automatic logic terminates(jv_sym_kind_e kind, logic frame_last);
    return kind == SK_ABORT || (kind == SK_ROW_END && frame_last);
  endfunction

  // symbol intake, a link slice waits for the packet framing between slices
  logic go;

  assign go = !link_i || (slice_open_i && !closing_q);
  assign sym_ready_o = open_i && !closed_q && (abort_q || (room_i && !bubble_q && go));
  assign accept = sym_valid_i && sym_ready_o;

  // a parity error ends the frame in the JPEG mode and only the slice's data in the link mode
  assign perr = p2_valid_q && p2_q.kind == SK_CODE && lk_perr_i && !dead_q;
  assign perr_frame = perr && !link_i;
  assign perr_slice = perr && link_i;
  assign kill = abort_q || perr_frame;

  assign lk_valid_o = accept && !abort_q && !dead_q && sym_i.kind == SK_CODE;
  assign lk_table_o = sym_i.table_id;
  assign lk_symbol_o = sym_i.symbol;

  // symbols taken after a parity error are dropped until the one that ends the frame
  logic sym_ends_frame;
  logic p1_ends_frame;

  assign sym_ends_frame = terminates(sym_i.kind, sym_i.frame_last);
  assign p1_ends_frame = terminates(p1_q.kind, p1_q.frame_last);
  assign term_now = (accept && kill && sym_ends_frame) || (perr_frame && p1_valid_q && p1_ends_frame);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      term_q <= 1'b0;
      closed_q <= 1'b0;
      bubble_q <= 1'b0;
      closing_q <= 1'b0;
    end else if (frame_begin_i) begin
      abort_q <= 1'b0;
      term_q <= 1'b0;
      closed_q <= 1'b0;
      bubble_q <= 1'b0;
      closing_q <= 1'b0;
    end else begin
      if (perr_frame || abort_i) begin
        abort_q <= 1'b1;
      end
      if (slice_opened_i) begin
        closing_q <= 1'b0;
      end else if (accept && !kill && link_i && sym_i.kind == SK_ROW_END) begin
        closing_q <= 1'b1;
      end
      if (term_now) begin
        term_q   <= 1'b1;
        closed_q <= 1'b1;
      end
      if (accept && !kill && sym_i.kind == SK_ROW_END && sym_i.frame_last) begin
        closed_q <= 1'b1;
      end
      // leave the output one free cycle for the second word of a packet end
      bubble_q <= accept && !kill && sym_i.kind == SK_ROW_END &&
          (sym_i.slice_last || sym_i.frame_last);
    end
  end

  assign abort_o = (perr_frame || abort_i) && !abort_q;
  assign aborted_o = abort_q;
  assign term_seen_o = term_q;

  // the rest of a link slice after a parity error passes without bits, up to its row end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= 1'b0;
    end else if (frame_begin_i || slice_opened_i) begin
      dead_q <= 1'b0;
    end else if (perr_slice) begin
      dead_q <= 1'b1;
    end
  end

  assign slice_perr_o = perr_slice;
  assign slice_lost_o = p2_valid_q && p2_q.kind == SK_ROW_END && dead_q;

  // look-up wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= accept && !kill && sym_i.kind != SK_ABORT;
      p2_valid_q <= p1_valid_q && !perr_frame;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      p1_q.kind       <= sym_i.kind;
      p1_q.extra      <= sym_i.extra;
      p1_q.extra_len  <= sym_i.extra_len;
      p1_q.mcu_last   <= sym_i.mcu_last;
      p1_q.slice_last <= sym_i.slice_last;
      p1_q.frame_last <= sym_i.frame_last;
    end
    if (p1_valid_q) begin
      p2_q <= p1_q;
    end
  end

  // code and extra bits, each left-aligned
  logic dropped;

  assign dropped = perr_slice || dead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_q.mcu_last   <= p2_q.mcu_last && !perr_frame;
      p3_q.slice_last <= p2_q.slice_last;
      p3_q.frame_last <= p2_q.frame_last;
      if (perr_frame) begin
        p3_q.kind <= IT_TERM;
      end else if (p2_q.kind == SK_ROW_END) begin
        p3_q.kind <= IT_ROW_END;
      end else begin
        p3_q.kind <= IT_DATA;
      end
      if (p2_q.kind == SK_CODE && !dropped) begin
        p3_q.code     <= lk_code_i << (CLEN_W'(CODE_W) - lk_len_i);
        p3_q.code_len <= lk_len_i;
      end else begin
        p3_q.code     <= '0;
        p3_q.code_len <= '0;
      end
      if (p2_q.kind == SK_ROW_END || dropped) begin
        p3_q.extra     <= '0;
        p3_q.extra_len <= '0;
      end else begin
        p3_q.extra     <= p2_q.extra << (CLEN_W'(EXTRA_W) - p2_q.extra_len);
        p3_q.extra_len <= p2_q.extra_len;
      end
    end
  end

  // one left-aligned word of up to 32 bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_valid_q) begin
      p4_q.kind <= p3_q.kind;
      p4_q.word <= {p3_q.code, 16'b0} | ({p3_q.extra, 16'b0} >> p3_q.code_len);
      p4_q.nbits <= NBITS_W'(p3_q.code_len) + NBITS_W'(p3_q.extra_len);
      p4_q.mcu_last <= p3_q.mcu_last;
      p4_q.slice_last <= p3_q.slice_last;
      p4_q.frame_last <= p3_q.frame_last;
    end
  end

  // bit accumulator, row ends and markers
  localparam int unsigned JOIN_W = WORD_W + 7;

  logic [6:0] pend_q;
  logic [2:0] fill_q;
  logic [2:0] row_q;
  logic [SLICE_W-1:0] slice_q;
  logic [JOIN_W-1:0] joined;
  logic [NBITS_W-1:0] total;
  logic [2:0] nbytes;
  logic [6:0] pend_next;
  logic [7:0] pad_byte;
  logic has_pad;
  logic ends_frame;
  logic ends_packet;
  logic [7:0] marker_code;
  bytes_t group;

  assign joined = {pend_q, WORD_W'(0)} | ({p4_q.word, 7'b0} >> fill_q);
  assign total = NBITS_W'(fill_q) + p4_q.nbits;
  assign nbytes = total[NBITS_W-1:3];
  assign pad_byte = {pend_q, 1'b0} | (8'hFF >> fill_q);
  assign has_pad = fill_q != 3'd0;
  assign ends_frame = p4_q.kind == IT_TERM || p4_q.frame_last;
  assign ends_packet = p4_q.kind == IT_TERM || p4_q.slice_last || p4_q.frame_last;
  assign marker_code = ends_frame ? EOI : RST0 | {5'b0, row_q};

  always_comb begin
    case (nbytes)
      3'd0: pend_next = joined[JOIN_W-1-:7];
      3'd1: pend_next = joined[JOIN_W-9-:7];
      3'd2: pend_next = joined[JOIN_W-17-:7];
      3'd3: pend_next = joined[JOIN_W-25-:7];
      default: pend_next = joined[JOIN_W-33-:7];
    endcase
  end

  always_comb begin
    group = '0;
    group.mcu_last = p4_q.mcu_last;
    group.tuser.kind = link_i ? PKT_LINK_SLICE : PKT_JPEG_SLICE;
    group.tuser.frame_num = frame_num_i;
    group.tuser.slice = slice_q;
    if (p4_q.kind == IT_DATA) begin
      for (int i = 0; i < 4; i++) begin
        group.data[i] = joined[JOIN_W-1-8*i-:8];
      end
      group.count   = nbytes;
      group.counted = 4'b1111;
      group.nbits   = p4_q.nbits;
    end else begin
      group.last = ends_packet;
      group.eoi  = ends_frame;
      if (link_i) begin
        group.data[0] = pad_byte;
        group.count   = {2'b00, has_pad};
      end else if (has_pad) begin
        group.data   = {8'h00, marker_code, MARKER, pad_byte};
        group.count  = 3'd3;
        group.marker = 4'b0110;
      end else begin
        group.data   = {8'h00, 8'h00, marker_code, MARKER};
        group.count  = 3'd2;
        group.marker = 4'b0011;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q  <= '0;
      fill_q  <= '0;
      row_q   <= '0;
      slice_q <= '0;
    end else if (frame_begin_i) begin
      pend_q  <= '0;
      fill_q  <= '0;
      row_q   <= '0;
      slice_q <= '0;
    end else if (p4_valid_q) begin
      if (p4_q.kind == IT_DATA) begin
        pend_q <= pend_next;
        fill_q <= total[2:0];
      end else begin
        pend_q <= '0;
        fill_q <= '0;
        row_q  <= row_q + 1'b1;
        if (ends_packet) begin
          slice_q <= slice_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p4_valid_q) begin
      p5_q <= group;
    end
  end

  // byte stuffing and the data bit count D
  logic [3:0][2:0] position;
  logic [GROUP_N-1:0][7:0] stuffed;
  logic [2:0] stuff_count;
  logic [2:0] stuff_counted;
  logic [NBITS_W:0] increment;
  logic grp_valid_q;
  logic [GROUP_N-1:0][7:0] grp_data_q;
  logic [COUNT_W-1:0] grp_count_q;
  logic grp_last_q;
  logic grp_eoi_q;
  jv_tuser_t grp_tuser_q;
  logic [31:0] data_bits_q;
  logic mcu_done_q;
  logic [1:0] lost;
  logic [3:0] owed_q;
  logic owed_pulse;

  always_comb begin
    stuff_count   = '0;
    stuff_counted = '0;
    for (int i = 0; i < 4; i++) begin
      position[i] = 3'(i) + stuff_count;
      if (!link_i && 3'(i) < p5_q.count && p5_q.data[i] == MARKER && !p5_q.marker[i]) begin
        stuff_count = stuff_count + 1'b1;
        if (p5_q.counted[i]) begin
          stuff_counted = stuff_counted + 1'b1;
        end
      end
    end
  end

  always_comb begin
    stuffed = '0;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < p5_q.count) begin
        stuffed[position[i]] = p5_q.data[i];
      end
    end
  end

  assign increment = (NBITS_W + 1)'(p5_q.nbits) + {1'b0, stuff_counted, 3'b0};

  // mcu reports owed for dropped symbols, because jv_md waits on them before it can reach the abort
  assign lost = 2'(perr_frame && p2_q.mcu_last) + 2'(perr_frame && p1_valid_q && p1_q.mcu_last) +
      2'(accept && kill && sym_i.mcu_last);
  // owed reports wait for the MCUs still ahead of them in the pipeline, so reports stay in order
  assign owed_pulse = owed_q != '0 && !(p3_valid_q && p3_q.mcu_last) &&
      !(p4_valid_q && p4_q.mcu_last) && !(p5_valid_q && p5_q.mcu_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (frame_begin_i) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + 4'(lost) - 4'(owed_pulse);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_valid_q <= 1'b0;
      mcu_done_q  <= 1'b0;
      data_bits_q <= '0;
    end else begin
      grp_valid_q <= p5_valid_q;
      mcu_done_q  <= (p5_valid_q && p5_q.mcu_last) || owed_pulse;
      if (frame_begin_i) begin
        data_bits_q <= '0;
      end else if (p5_valid_q) begin
        data_bits_q <= p5_q.last ? '0 : data_bits_q + 32'(increment);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p5_valid_q) begin
      grp_data_q  <= stuffed;
      grp_count_q <= COUNT_W'(p5_q.count) + COUNT_W'(stuff_count);
      grp_last_q  <= p5_q.last;
      grp_eoi_q   <= p5_q.eoi;
      grp_tuser_q <= p5_q.tuser;
    end
  end

  assign grp_valid_o = grp_valid_q;
  assign grp_data_o = grp_data_q;
  assign grp_count_o = grp_count_q;
  assign grp_last_o = grp_last_q;
  assign grp_eoi_o = grp_eoi_q;
  assign grp_tuser_o = grp_tuser_q;
  assign pk_mcu_done_o = mcu_done_q;
  assign pk_data_bits_o = data_bits_q;
  assign busy_o = p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q || p5_valid_q || grp_valid_q;

  // checks
  logic carries_extra;

  assign carries_extra = accept && (sym_i.kind == SK_CODE || sym_i.kind == SK_RAW);

  `JV_ASSERT_HS(sym_hs_a, sym_valid_i, sym_ready_o, sym_i)
  `JV_ASSERT(code_len_a, !(p2_valid_q && p2_q.kind == SK_CODE && !dead_q) || lk_len_i != '0)
  `JV_ASSERT(abort_sym_a, !(accept && sym_i.kind == SK_ABORT) || kill)
  `JV_ASSERT(idle_at_begin_a, !frame_begin_i || !busy_o)
  `JV_ASSERT(owed_bound_a, owed_q != 4'hF)
  `JV_ASSERT(owed_drained_a, !frame_begin_i || owed_q == '0)
  `JV_ASSERT(extra_len_a, !carries_extra || sym_i.extra_len <= CLEN_W'(EXTRA_W))
  `JV_ASSERT(nbits_a, !p4_valid_q || p4_q.nbits <= NBITS_W'(WORD_W))
  `JV_ASSERT(group_count_a, !grp_valid_q || grp_count_q <= COUNT_W'(GROUP_N))
  `JV_ASSERT(
      link_row_end_a,
      !(accept && link_i && sym_i.kind == SK_ROW_END) || sym_i.slice_last || sym_i.frame_last)
  `JV_ASSERT(link_abort_a, !abort_i || link_i)
  `JV_ASSERT_NEVER(dead_jpeg_a, dead_q && !link_i)
  `JV_ASSERT_NEVER(dead_abort_a, dead_q && abort_q)

`ifndef SYNTHESIS
  // no bit lost: bits into the accumulator equal bytes out plus the open bits
  logic [47:0] bits_in_q;
  logic [47:0] bytes_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_in_q   <= '0;
      bytes_out_q <= '0;
    end else begin
      if (p4_valid_q && !frame_begin_i) begin
        if (p4_q.kind == IT_DATA) begin
          bits_in_q   <= bits_in_q + 48'(p4_q.nbits);
          bytes_out_q <= bytes_out_q + 48'(nbytes);
        end else if (has_pad) begin
          bits_in_q   <= bits_in_q + 48'(4'd8 - 4'(fill_q));
          bytes_out_q <= bytes_out_q + 48'd1;
        end
      end
    end
  end

  `JV_ASSERT(bits_kept_a, bits_in_q == {bytes_out_q[44:0], 3'b0} + 48'(fill_q))
`endif

endmodule

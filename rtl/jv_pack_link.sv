`include "jv_assert.svh"

module jv_pack_link
  import jv_pkg::*;
  import jv_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // frame
    input logic                   link_i,
    input logic                   frame_begin_i,
    input logic [FRAME_NUM_W-1:0] frame_num_i,
    input logic [   SET_ID_W-1:0] set_id_i,
    input logic                   room_i,

    // first symbol of the next slice, which names the slice's table set
    input logic sym_valid_i,
    input logic sym_dflt_i,

    // byte groups of the header and of the slice data
    input logic      grp_valid_i,
    input jv_group_t grp_i,
    input logic      grp_perr_i,

    // byte groups with the packet framing
    output logic      grp_valid_o,
    output jv_group_t grp_o,

    // slice open for data, and the pulse that opens it
    output logic open_o,
    output logic opened_o,
    output logic idle_o
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned FIELD_BYTES = CRC_W / 8;

  typedef enum logic [2:0] {
    LK_PASS,
    LK_LENGTH,
    LK_CRC,
    LK_GAP,
    LK_OPEN,
    LK_END
  } state_e;

  state_e state_q;
  logic in_slice_q;
  logic fresh_q;
  logic eoi_q;
  logic header_bad_q;
  logic [SLICE_W-1:0] slice_q;
  logic [CNT_W-1:0] bytes_q;
  jv_tuser_t tuser_q;
  logic crc_busy;
  logic [CRC_W-1:0] crc;

  logic pass;
  logic ends;
  logic send_length;
  logic send_crc;
  logic send_open;
  logic out_valid;
  jv_group_t out;
  jv_tuser_t open_tuser;
  logic [15:0] slice_index;
  logic [SET_ID_W-1:0] slice_set;

  assign pass = link_i && state_q == LK_PASS && grp_valid_i;
  assign ends = pass && grp_i.last;
  assign send_length = state_q == LK_LENGTH && room_i;
  assign send_crc = state_q == LK_CRC && room_i && !crc_busy;
  assign send_open = state_q == LK_OPEN && room_i && sym_valid_i;

  // a slice header waits for the slice's first symbol, because the slice keeps its own set
  assign slice_index = 16'(slice_q);
  assign slice_set = sym_dflt_i ? '0 : set_id_i;

  assign open_tuser = packet_tuser(PKT_LINK_SLICE, frame_num_i, slice_q);

  // packet ends become the byte count and the crc, and a slice header follows unless the frame ends
  always_comb begin
    out_valid = pass || send_length || send_crc || send_open;
    out = grp_i;
    out.last = 1'b0;
    out.eoi = 1'b0;
    if (send_length) begin
      out.data  = {32'b0, bytes_q[7:0], bytes_q[15:8], bytes_q[23:16], bytes_q[31:24]};
      out.count = GROUP_COUNT_W'(FIELD_BYTES);
      out.tuser = tuser_q;
    end else if (send_crc) begin
      out.data  = {32'b0, crc[7:0], crc[15:8], crc[23:16], crc[31:24]};
      out.count = GROUP_COUNT_W'(FIELD_BYTES);
      out.last  = 1'b1;
      out.eoi   = eoi_q;
      out.tuser = tuser_q;
    end else if (send_open) begin
      out.data = {
        slice_set,
        slice_index[7:0],
        slice_index[15:8],
        frame_num_i[7:0],
        frame_num_i[15:8],
        LINK_KIND_SLICE,
        LINK_SYNC1,
        LINK_SYNC0
      };
      out.count = GROUP_COUNT_W'(BS_KW);
      out.tuser = open_tuser;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LK_PASS;
      in_slice_q   <= 1'b0;
      fresh_q      <= 1'b1;
      eoi_q        <= 1'b0;
      header_bad_q <= 1'b0;
      slice_q      <= '0;
      bytes_q      <= '0;
      tuser_q      <= '0;
    end else if (frame_begin_i) begin
      state_q      <= LK_PASS;
      in_slice_q   <= 1'b0;
      fresh_q      <= 1'b1;
      eoi_q        <= 1'b0;
      header_bad_q <= 1'b0;
      slice_q      <= '0;
      bytes_q      <= '0;
    end else begin
      if (out_valid && !send_crc) begin
        fresh_q <= 1'b0;
      end
      if (pass) begin
        tuser_q <= grp_i.tuser;
        header_bad_q <= header_bad_q || grp_perr_i;
        if (in_slice_q) begin
          bytes_q <= bytes_q + CNT_W'(grp_i.count);
        end
      end
      unique case (state_q)
        LK_PASS: begin
          if (ends) begin
            state_q <= in_slice_q ? LK_LENGTH : LK_CRC;
            eoi_q   <= in_slice_q ? grp_i.eoi : header_bad_q || grp_perr_i;
          end
        end
        LK_LENGTH: begin
          if (send_length) begin
            state_q <= LK_CRC;
          end
        end
        LK_CRC: begin
          if (send_crc) begin
            state_q <= eoi_q ? LK_END : LK_GAP;
            fresh_q <= 1'b1;
            if (in_slice_q) begin
              slice_q <= slice_q + 1'b1;
            end
          end
        end
        LK_GAP:  state_q <= LK_OPEN;
        LK_OPEN: begin
          if (send_open) begin
            state_q    <= LK_PASS;
            in_slice_q <= 1'b1;
            bytes_q    <= '0;
            tuser_q    <= open_tuser;
          end
        end
        default: ;
      endcase
    end
  end

  // crc over every byte sent before it in the packet
  jv_pack_crc u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_valid && !send_crc),
      .init_i (fresh_q),
      .data_i (out.data),
      .count_i(out.count),
      .busy_o (crc_busy),
      .crc_o  (crc)
  );

  // registered in the link mode, passed through unchanged in the JPEG mode
  logic valid_q;
  jv_group_t group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= link_i && out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      group_q <= out;
    end
  end

  assign grp_valid_o = link_i ? valid_q : grp_valid_i;
  assign grp_o = link_i ? group_q : grp_i;

  assign open_o = link_i && state_q == LK_PASS && in_slice_q;
  assign opened_o = link_i && send_open;
  assign idle_o = !valid_q && !crc_busy && (state_q == LK_PASS || state_q == LK_END);

  // checks
  `JV_ASSERT_NEVER(input_busy_a, link_i && grp_valid_i && state_q != LK_PASS)
  `JV_ASSERT_NEVER(slice_index_a, pass && in_slice_q && grp_i.tuser.slice != slice_q)
  `JV_ASSERT_NEVER(slice_kind_a, pass && in_slice_q && grp_i.tuser.kind != PKT_LINK_SLICE)
  `JV_ASSERT_NEVER(header_kind_a, pass && !in_slice_q && grp_i.tuser.kind != PKT_LINK_HEADER)
  `JV_ASSERT_NEVER(begin_busy_a, frame_begin_i && link_i && !idle_o)

endmodule

`include "jv_assert.svh"

module jv_mbuf
  import jv_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  rec_tvalid_i,
    output logic                  rec_tready_o,
    input  logic     [REC_DW-1:0] rec_tdata_i,
    input  logic                  rec_tlast_i,
    input  logic                  init_done_i,
    output logic                  frame_start_o,
    output logic                  frame_open_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the mode, chroma format and frame geometry are needed here
    input  jv_desc_t              desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  frame_begin_i,
    input  logic                  build_busy_i,
    input  logic                  loss_busy_i,
    input  logic                  frame_done_i,
    input  logic                  verdict_valid_i,
    input  logic                  verdict_reject_i,
    input  logic                  abort_i,
    input  logic                  hdr_done_i,
    input  logic                  md_idle_i,
    input  logic                  sym_le1_i,
    output logic                  job_valid_o,
    input  logic                  job_ready_i,
    output jv_job_t               job_o,
    input  logic                  slot_rd_en_i,
    input  logic                  slot_rd_slot_i,
    input  logic     [BEAT_W-1:0] slot_rd_beat_i,
    output logic     [REC_DW-1:0] slot_rd_data_o,
    input  logic                  slot_free_i,
    input  logic                  slot_free_id_i,
    output logic                  ev_short_o,
    output logic                  ev_long_o,
    output logic                  ev_order_o,
    output logic                  ev_cut_o,
    output logic                  ev_extra_o
);

  localparam int unsigned SLOT_DEPTH = 2 ** (BEAT_W + 1);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_WAIT,
    FRAME_RUN
  } frame_state_e;

  typedef enum logic [1:0] {
    PHASE_HEADER,
    PHASE_SAMPLE,
    PHASE_DROP
  } phase_e;

  // frame geometry, two stages after frame_begin_i
  logic geometry_q;
  logic link_q;
  logic [MCU_W-1:0] last_col_q;
  logic [MCU_W-1:0] last_row_q;
  logic [MCU_W-1:0] slice_rows_q;
  logic [MCU_W-1:0] last_slice_row_q;
  logic [BEAT_W-1:0] last_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      geometry_q <= 1'b0;
      link_q <= 1'b0;
      last_col_q <= '0;
      last_row_q <= '0;
      slice_rows_q <= '0;
      last_slice_row_q <= '0;
      last_beat_q <= '0;
    end else begin
      geometry_q <= frame_begin_i;
      if (frame_begin_i) begin
        link_q <= desc_i.mode == MODE_LINK;
        last_col_q <= desc_i.mcu_cols - 1'b1;
        last_row_q <= desc_i.mcu_rows - 1'b1;
        slice_rows_q <= desc_i.rows_per_slice < desc_i.mcu_rows ?
            desc_i.rows_per_slice : desc_i.mcu_rows;
        last_beat_q <= beats_per_record(desc_i.mode, desc_i.chroma) - 1'b1;
      end
      if (geometry_q) begin
        last_slice_row_q <= slice_rows_q - 1'b1;
      end
    end
  end

  // next position of the open frame
  logic [MCU_W-1:0] pos_x_q;
  logic [MCU_W-1:0] pos_y_q;
  logic [MCU_W-1:0] slice_row_q;
  logic at_row_end;
  logic at_slice_end;
  logic at_frame_end;
  logic at_slice_start;

  assign at_row_end = pos_x_q == last_col_q;
  assign at_slice_end = at_row_end && (slice_row_q == last_slice_row_q || pos_y_q == last_row_q);
  assign at_frame_end = at_row_end && pos_y_q == last_row_q;
  assign at_slice_start = pos_x_q == '0 && slice_row_q == '0;

  // state
  frame_state_e frame_state_q;
  phase_e phase_q;
  logic ready_q;
  logic frame_start_q;
  logic frame_open_q;
  logic noted_q;
  logic abort_q;
  logic drop_q;
  logic early_valid_q;
  logic [MCU_W-1:0] early_x_q;
  logic [MCU_W-1:0] early_y_q;
  logic [BEAT_W-1:0] beat_q;
  logic write_slot_q;
  logic next_slot_q;
  logic [1:0] slot_busy_q;
  logic [1:0] slot_issued_q;
  logic signed [15:0] mv_x_q;
  logic signed [15:0] mv_y_q;
  logic accept;

  // header in hand, the beat being accepted or the header register, which
  // holds a header until its record can proceed
  logic hdr_q;
  logic hdr_sof_q;
  logic hdr_last_q;
  logic [MCU_W-1:0] hdr_x_q;
  logic [MCU_W-1:0] hdr_y_q;
  logic signed [15:0] hdr_mv_x_q;
  logic signed [15:0] hdr_mv_y_q;
  logic head_port;
  logic head_valid;
  logic head_sof;
  logic head_last;
  logic [MCU_W-1:0] head_x;
  logic [MCU_W-1:0] head_y;
  logic signed [15:0] head_mv_x;
  logic signed [15:0] head_mv_y;
  logic in_outside;
  logic in_here;
  logic in_ahead;
  logic in_ended;

  assign head_port = accept && phase_q == PHASE_HEADER;

  always_comb begin
    if (hdr_q) begin
      head_valid = 1'b1;
      head_sof = hdr_sof_q;
      head_last = hdr_last_q;
      head_x = hdr_x_q;
      head_y = hdr_y_q;
      head_mv_x = hdr_mv_x_q;
      head_mv_y = hdr_mv_y_q;
    end else begin
      head_valid = head_port;
      head_sof = rec_tdata_i[HDR_SOF_BIT];
      head_last = rec_tlast_i;
      head_x = rec_tdata_i[HDR_X_LSB+:MCU_W];
      head_y = rec_tdata_i[HDR_Y_LSB+:MCU_W];
      head_mv_x = rec_tdata_i[HDR_MVX_LSB+:16];
      head_mv_y = rec_tdata_i[HDR_MVY_LSB+:16];
    end
  end

  assign in_outside = head_x > last_col_q || head_y > last_row_q;
  assign in_here = head_x == pos_x_q && head_y == pos_y_q;
  assign in_ahead = !in_outside && (head_y > pos_y_q || (head_y == pos_y_q && head_x > pos_x_q));

  // at or after the first dropped position of the latest early slice end
  assign in_ended = link_q && early_valid_q && !in_outside &&
      (head_y > early_y_q || (head_y == early_y_q && head_x >= early_x_q));

  // job queue
  logic queue_ready;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic gate_open;
  logic can_complete;
  logic final_beat;
  logic alloc_slot;

  assign gate_open = hdr_done_i && md_idle_i && sym_le1_i && queue_count == '0;
  assign can_complete = queue_ready && (!at_slice_end || gate_open);
  assign final_beat = beat_q == last_beat_q;
  assign alloc_slot = slot_busy_q[next_slot_q] ? !next_slot_q : next_slot_q;

  // every beat of a slice's last record waits for the gate, the header too,
  // because any of them can carry the record's tlast. the gate inputs come
  // straight from flops, so tready still sees no record input. a drop run
  // holds no record and passes the slice end without the gate
  logic slice_hold;

  assign slice_hold = frame_state_q == FRAME_RUN && phase_q != PHASE_DROP && !drop_q &&
      at_slice_end && !gate_open;
  assign rec_tready_o = ready_q && init_done_i && !slice_hold;
  assign accept = rec_tvalid_i && rec_tready_o;

  // intake decisions
  jv_job_kind_e skip_kind;
  logic push;
  jv_job_kind_e push_kind;
  logic start_frame;
  logic take_slot;
  logic release_slot;
  logic take_header;
  logic advance_beat;
  logic send_abort;
  logic set_noted;
  logic drop_begin;
  logic early_set;
  logic ev_short;
  logic ev_long;
  logic ev_order;
  logic ev_cut;
  logic ev_extra;
  phase_e phase_d;

  assign skip_kind = link_q ? JOB_DROP : JOB_FILL;

  always_comb begin
    push = 1'b0;
    push_kind = skip_kind;
    start_frame = 1'b0;
    take_slot = 1'b0;
    release_slot = 1'b0;
    take_header = 1'b0;
    advance_beat = 1'b0;
    send_abort = 1'b0;
    set_noted = 1'b0;
    drop_begin = 1'b0;
    early_set = 1'b0;
    ev_short = 1'b0;
    ev_long = 1'b0;
    ev_order = 1'b0;
    ev_cut = 1'b0;
    ev_extra = 1'b0;
    phase_d = phase_q;

    if (abort_q) begin
      // one JOB_ABORT replaces the jobs not yet issued
      if (frame_state_q == FRAME_RUN && queue_ready) begin
        push = 1'b1;
        push_kind = JOB_ABORT;
        send_abort = 1'b1;
        if (phase_q == PHASE_SAMPLE) begin
          release_slot = 1'b1;
          ev_extra = 1'b1;
          phase_d = PHASE_DROP;
        end
      end
    end else if (init_done_i) begin
      // the rest of an ended link slice, one drop per cycle. headers wait
      // until the run is over, so every record is judged against the
      // position after it
      if (drop_q && queue_ready) begin
        push = 1'b1;
      end

      unique case (phase_q)
        PHASE_HEADER: begin
          if (head_valid && frame_state_q == FRAME_RUN && !drop_q) begin
            if (head_sof || in_ahead) begin
              // fill or drop the positions in front of a record ahead of P
              // or of the start of the next frame, holding the header
              // meanwhile
              if (queue_ready) begin
                push = 1'b1;
                set_noted = 1'b1;
                early_set = link_q && !noted_q;
                ev_cut = !noted_q && head_sof;
                ev_order = !noted_q && !head_sof;
              end
            end else if (in_here && link_q && noted_q && !at_slice_start) begin
              // reached by drops inside its slice, so the slice stays empty
              take_header = 1'b1;
              drop_begin = 1'b1;
              phase_d = head_last ? PHASE_HEADER : PHASE_DROP;
            end else if (in_here) begin
              if (head_last && link_q) begin
                take_header = 1'b1;
                drop_begin = 1'b1;
                early_set = 1'b1;
                ev_short = 1'b1;
              end else if (head_last) begin
                if (queue_ready) begin
                  take_header = 1'b1;
                  push = 1'b1;
                  ev_short = 1'b1;
                end
              end else if (!(&slot_busy_q)) begin
                take_header = 1'b1;
                take_slot = 1'b1;
                phase_d = PHASE_SAMPLE;
              end
            end else begin
              take_header = 1'b1;
              ev_order = !in_ended;
              phase_d = head_last ? PHASE_HEADER : PHASE_DROP;
            end
          end else if (head_valid && frame_state_q == FRAME_IDLE) begin
            if (head_sof) begin
              start_frame = !frame_open_q && !build_busy_i && !loss_busy_i;
            end else begin
              take_header = 1'b1;
              ev_extra = 1'b1;
              phase_d = head_last ? PHASE_HEADER : PHASE_DROP;
            end
          end
        end
        PHASE_SAMPLE: begin
          if (accept && (final_beat || rec_tlast_i)) begin
            if (final_beat && rec_tlast_i) begin
              push = 1'b1;
              push_kind = JOB_MCU;
            end else begin
              release_slot = 1'b1;
              push = !link_q;
              drop_begin = link_q;
              early_set = link_q;
            end
            ev_short = !final_beat;
            ev_long  = !rec_tlast_i;
            phase_d  = rec_tlast_i ? PHASE_HEADER : PHASE_DROP;
          end else if (accept) begin
            advance_beat = 1'b1;
          end
        end
        default: begin
          if (accept && rec_tlast_i) begin
            phase_d = PHASE_HEADER;
          end
        end
      endcase
    end
  end

  // next state
  logic load_header;
  logic hdr_d;
  logic abort_d;
  logic [BEAT_W-1:0] beat_d;
  logic [QUEUE_COUNT_W-1:0] queue_count_d;
  logic ready_d;

  assign load_header = head_port && !take_header;
  assign hdr_d = load_header || (hdr_q && !take_header);
  assign queue_count_d = queue_count + QUEUE_COUNT_W'(push) -
      QUEUE_COUNT_W'(job_valid_o && job_ready_i);

  // an abort in the cycle that issues the frame's last job finds the frame
  // state idle and is dropped, because no job remains to replace
  assign abort_d = frame_state_q == FRAME_RUN && (abort_i || (abort_q && !send_abort));

  always_comb begin
    if (take_slot) begin
      beat_d = '0;
    end else if (advance_beat) begin
      beat_d = beat_q + 1'b1;
    end else begin
      beat_d = beat_q;
    end
  end

  // ready is decided a cycle ahead. every sample beat needs queue space
  // because an early tlast pushes its fill at once
  always_comb begin
    unique case (phase_d)
      PHASE_HEADER: ready_d = !hdr_d;
      PHASE_SAMPLE: ready_d = !abort_d && queue_count_d != QUEUE_COUNT_W'(QUEUE_DEPTH);
      default:      ready_d = !abort_d;
    endcase
  end

  // frame and position state
  logic advance;

  assign advance = push && push_kind != JOB_ABORT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_state_q <= FRAME_IDLE;
      frame_start_q <= 1'b0;
      frame_open_q <= 1'b0;
      abort_q <= 1'b0;
      drop_q <= 1'b0;
      early_valid_q <= 1'b0;
      early_x_q <= '0;
      early_y_q <= '0;
      pos_x_q <= '0;
      pos_y_q <= '0;
      slice_row_q <= '0;
    end else begin
      frame_start_q <= start_frame;
      abort_q <= abort_d;

      // clear the early end at the next frame's start, ahead of its mode, so that it never
      // stands in a JPEG frame
      if (start_frame) begin
        frame_state_q <= FRAME_WAIT;
        frame_open_q  <= 1'b1;
        early_valid_q <= 1'b0;
      end

      if (frame_state_q == FRAME_WAIT && verdict_valid_i) begin
        if (verdict_reject_i) begin
          frame_state_q <= FRAME_IDLE;
          frame_open_q  <= 1'b0;
        end else begin
          frame_state_q <= FRAME_RUN;
          pos_x_q <= '0;
          pos_y_q <= '0;
          slice_row_q <= '0;
        end
      end

      if (early_set) begin
        early_valid_q <= 1'b1;
        early_x_q <= pos_x_q;
        early_y_q <= pos_y_q;
      end

      // a drop run ends with its slice or gives way to an abort
      if (drop_begin) begin
        drop_q <= 1'b1;
      end else if (send_abort || (drop_q && advance && at_slice_end)) begin
        drop_q <= 1'b0;
      end

      if (frame_done_i) begin
        frame_open_q <= 1'b0;
      end

      if (send_abort) begin
        frame_state_q <= FRAME_IDLE;
      end

      if (advance) begin
        if (at_frame_end) begin
          frame_state_q <= FRAME_IDLE;
        end
        if (at_row_end) begin
          pos_x_q <= '0;
          pos_y_q <= pos_y_q + 1'b1;
        end else begin
          pos_x_q <= pos_x_q + 1'b1;
        end
        if (at_slice_end) begin
          slice_row_q <= '0;
        end else if (at_row_end) begin
          slice_row_q <= slice_row_q + 1'b1;
        end
      end
    end
  end

  // intake state, header register and slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_HEADER;
      ready_q <= 1'b0;
      hdr_q <= 1'b0;
      hdr_sof_q <= 1'b0;
      hdr_last_q <= 1'b0;
      hdr_x_q <= '0;
      hdr_y_q <= '0;
      noted_q <= 1'b0;
      beat_q <= '0;
      write_slot_q <= 1'b0;
      next_slot_q <= 1'b0;
      slot_busy_q <= '0;
      slot_issued_q <= '0;
    end else begin
      phase_q <= phase_d;
      ready_q <= ready_d;
      hdr_q   <= hdr_d;
      beat_q  <= beat_d;

      // a header that started its frame is then that frame's first record
      if (load_header) begin
        hdr_sof_q <= head_sof && !start_frame;
        hdr_last_q <= head_last;
        hdr_x_q <= head_x;
        hdr_y_q <= head_y;
      end else if (start_frame) begin
        hdr_sof_q <= 1'b0;
      end

      if (take_header || start_frame || send_abort) begin
        noted_q <= 1'b0;
      end else if (set_noted) begin
        noted_q <= 1'b1;
      end

      if (take_slot) begin
        write_slot_q <= alloc_slot;
        next_slot_q  <= !alloc_slot;
      end

      for (int s = 0; s < 2; s++) begin
        if (take_slot && alloc_slot == 1'(s)) begin
          slot_busy_q[s] <= 1'b1;
        end else if (release_slot && write_slot_q == 1'(s)) begin
          slot_busy_q[s] <= 1'b0;
        end else if (slot_free_i && slot_free_id_i == 1'(s)) begin
          slot_busy_q[s] <= 1'b0;
        end
        if (push && push_kind == JOB_MCU && write_slot_q == 1'(s)) begin
          slot_issued_q[s] <= 1'b1;
        end else if (slot_free_i && slot_free_id_i == 1'(s)) begin
          slot_issued_q[s] <= 1'b0;
        end
      end
    end
  end

  // vectors for the link mode
  always_ff @(posedge clk_i) begin
    if (load_header) begin
      hdr_mv_x_q <= head_mv_x;
      hdr_mv_y_q <= head_mv_y;
    end
    if (take_slot) begin
      mv_x_q <= head_mv_x;
      mv_y_q <= head_mv_y;
    end
  end

  // record slots
  logic slot_wr_en;

  assign slot_wr_en = accept && phase_q == PHASE_SAMPLE;

  jv_ram_1r1w #(
      .DEPTH(SLOT_DEPTH),
      .WIDTH(REC_DW)
  ) u_slots (
      .clk_i    (clk_i),
      .wr_en_i  (slot_wr_en),
      .wr_addr_i({write_slot_q, beat_q}),
      .wr_data_i(rec_tdata_i),
      .rd_en_i  (slot_rd_en_i),
      .rd_addr_i({slot_rd_slot_i, slot_rd_beat_i}),
      .rd_data_o(slot_rd_data_o)
  );

  // jobs
  jv_job_t push_job;
  logic link_mcu;
  logic [$bits(jv_job_t)-1:0] queue_out;

  assign link_mcu = push_kind == JOB_MCU && link_q;

  always_comb begin
    push_job.kind = push_kind;
    push_job.slot = push_kind == JOB_MCU ? write_slot_q : 1'b0;
    push_job.mcu_x = pos_x_q;
    push_job.mcu_y = pos_y_q;
    push_job.first_in_slice = pos_x_q == '0 && slice_row_q == '0;
    push_job.last_in_row = at_row_end || push_kind == JOB_ABORT;
    push_job.last_in_slice = at_slice_end || push_kind == JOB_ABORT;
    push_job.last_in_frame = at_frame_end || push_kind == JOB_ABORT;
    push_job.mv_x = link_mcu ? mv_x_q : '0;
    push_job.mv_y = link_mcu ? mv_y_q : '0;
  end

  jv_fifo #(
      .WIDTH($bits(jv_job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (push_job),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign job_o = jv_job_t'(queue_out);

  // events
  logic ev_short_q;
  logic ev_long_q;
  logic ev_order_q;
  logic ev_cut_q;
  logic ev_extra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_short_q <= 1'b0;
      ev_long_q  <= 1'b0;
      ev_order_q <= 1'b0;
      ev_cut_q   <= 1'b0;
      ev_extra_q <= 1'b0;
    end else begin
      ev_short_q <= ev_short;
      ev_long_q  <= ev_long;
      ev_order_q <= ev_order;
      ev_cut_q   <= ev_cut;
      ev_extra_q <= ev_extra;
    end
  end

  assign ev_short_o = ev_short_q;
  assign ev_long_o = ev_long_q;
  assign ev_order_o = ev_order_q;
  assign ev_cut_o = ev_cut_q;
  assign ev_extra_o = ev_extra_q;
  assign frame_start_o = frame_start_q;
  assign frame_open_o = frame_open_q;

  // checks
  `JV_ASSERT_HS(rec_hs_a, rec_tvalid_i, rec_tready_o, {rec_tdata_i, rec_tlast_i})
  `JV_ASSERT_HS(job_hs_a, job_valid_o, job_ready_i, job_o)
  `JV_ASSERT_NEVER(push_full_a, push && !queue_ready)
  `JV_ASSERT_NEVER(issued_idle_a, |(slot_issued_q & ~slot_busy_q))
  `JV_ASSERT_NEVER(write_idle_a,
                   slot_wr_en && (!slot_busy_q[write_slot_q] || slot_issued_q[write_slot_q]))
  `JV_ASSERT_NEVER(free_idle_a, slot_free_i && !slot_issued_q[slot_free_id_i])
  `JV_ASSERT_NEVER(read_idle_a, slot_rd_en_i && !slot_issued_q[slot_rd_slot_i])
  `JV_ASSERT_NEVER(gate_port_a, accept && phase_q == PHASE_SAMPLE && final_beat && !can_complete)
  `JV_ASSERT_NEVER(held_phase_a, hdr_q && phase_q != PHASE_HEADER)
  `JV_ASSERT_NEVER(sample_push_a, push && phase_d == PHASE_SAMPLE)
  `JV_ASSERT_NEVER(start_open_a,
                   start_frame && (frame_open_q || build_busy_i || loss_busy_i || !init_done_i))
  `JV_ASSERT_NEVER(verdict_stray_a, verdict_valid_i && frame_state_q != FRAME_WAIT)
  `JV_ASSERT_NEVER(verdict_early_a, verdict_valid_i && (frame_begin_i || geometry_q))
  `JV_ASSERT_NEVER(ready_reset_a, rec_tready_o && !init_done_i)

  // drop runs
  `JV_ASSERT_NEVER(drop_state_a, drop_q && (frame_state_q != FRAME_RUN || !link_q))
  `JV_ASSERT_NEVER(drop_phase_a, drop_q && phase_q == PHASE_SAMPLE)
  `JV_ASSERT_NEVER(drop_intake_a, drop_q && (take_header || take_slot || start_frame))
  `JV_ASSERT_NEVER(drop_begin_a, drop_begin && (drop_q || !link_q || push))
  `JV_ASSERT_NEVER(drop_wait_a, drop_q && !abort_q && queue_ready && !push)
  `JV_ASSERT_NEVER(drop_slot_a, drop_q && |(slot_busy_q & ~slot_issued_q))
  `JV_ASSERT_NEVER(fill_link_a, push && push_kind == JOB_FILL && link_q)
  `JV_ASSERT_NEVER(drop_jpeg_a, push && push_kind == JOB_DROP && !link_q)
  `JV_ASSERT_NEVER(early_jpeg_a, early_valid_q && !link_q)
  `JV_ASSERT_KNOWN(job_valid_known_a, job_valid_o)
  `JV_ASSERT_KNOWN(tready_known_a, rec_tready_o)

`ifndef SYNTHESIS
  // jobs leave in raster order, from (0, 0) at every frame
  logic order_open_q;
  logic order_row_end_q;
  logic [MCU_W-1:0] order_x_q;
  logic [MCU_W-1:0] order_y_q;
  logic job_fire;
  logic job_in_order;

  assign job_fire = job_valid_o && job_ready_i && job_o.kind != JOB_ABORT;

  always_comb begin
    if (!order_open_q) begin
      job_in_order = job_o.mcu_x == '0 && job_o.mcu_y == '0 && job_o.first_in_slice;
    end else if (order_row_end_q) begin
      job_in_order = job_o.mcu_x == '0 && job_o.mcu_y == order_y_q + 1'b1;
    end else begin
      job_in_order = job_o.mcu_x == order_x_q + 1'b1 && job_o.mcu_y == order_y_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_open_q <= 1'b0;
      order_row_end_q <= 1'b0;
      order_x_q <= '0;
      order_y_q <= '0;
    end else if (job_valid_o && job_ready_i) begin
      order_open_q <= job_o.kind != JOB_ABORT && !job_o.last_in_frame;
      order_row_end_q <= job_o.last_in_row;
      order_x_q <= job_o.mcu_x;
      order_y_q <= job_o.mcu_y;
    end
  end

  `JV_ASSERT(job_raster_a, job_fire |-> job_in_order)
  `JV_ASSERT(job_slot_a, job_fire && job_o.kind == JOB_MCU |-> slot_issued_q[job_o.slot])

  // once a slice drops a position, every later position of it is dropped
  logic order_dropping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_dropping_q <= 1'b0;
    end else if (job_valid_o && job_ready_i) begin
      order_dropping_q <= job_o.kind == JOB_DROP && !job_o.last_in_slice;
    end
  end

  `JV_ASSERT(drop_rest_a, job_fire && order_dropping_q |-> job_o.kind == JOB_DROP)
  `JV_ASSERT(
      drop_no_slot_a,
      job_fire && job_o.kind == JOB_DROP |-> job_o.slot == 1'b0 && job_o.mv_x == '0 && job_o.mv_y == '0)
`endif

endmodule

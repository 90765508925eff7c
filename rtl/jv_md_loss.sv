`include "jv_assert.svh"

module jv_md_loss
  import jv_pkg::*;
#(
    parameter int unsigned ROWS = MAX_MB_ROWS
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared descriptor also carries fields for other units
    input  jv_desc_t desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     frame_begin_i,
    input  logic     verdict_valid_i,
    input  logic     verdict_reject_i,
    input  logic     accept_intra_i,
    input  logic     loss_valid_i,
    output logic     loss_ready_o,
    input  jv_loss_t loss_i,
    output jv_rows_t clear_o,
    output logic     clear_all_o,
    output jv_rows_t mark_o,
    output logic     intra_o,
    output logic     lost_hdr_o,
    output logic     resend_o,
    output logic     ev_loss_err_o,
    output logic     ev_loss_intra_o,
    output logic     busy_o,
    output logic     pending_o
);

  localparam int unsigned ROW_W = $clog2(ROWS + 1);
  localparam int unsigned IDX_W = $clog2(HIST_LEN);
  localparam int unsigned PROD_W = LOSS_SW + ROW_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned RECIP_SHIFT = 15;
  localparam int unsigned RECIP_W = RECIP_SHIFT + 1;
  localparam int unsigned QUOT_W = ROW_W + RECIP_W;
  localparam int unsigned END_W = 2 * ROW_W;
  localparam int unsigned COUNT_W = $clog2(LOSS_DEPTH + 1);
  localparam int unsigned CYCLE_W = $clog2(WIDEN_MAX_CYCLES + 1);

  typedef enum logic [2:0] {
    L_IDLE,
    L_ROWS,
    L_ADD,
    L_RECIP,
    L_BACK,
    L_APPLY
  } loss_state_e;

  // reciprocals of the slice rows, floor(t / s) = (t * m(s)) >> 15 for every row t below 256
  typedef logic [RECIP_W-1:0] recip_table_t[ROWS+1];

  function automatic recip_table_t recip_table();
    recip_table_t table_out;
    table_out[0] = '0;
    for (int s = 1; s <= ROWS; s++) begin
      table_out[s] = RECIP_W'(((2 ** RECIP_SHIFT) + s - 1) / s);
    end
    return table_out;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  function automatic logic [AGE_W-1:0] age_next(logic [AGE_W-1:0] age);
    return age == AGE_MAX ? AGE_MAX : age + 1'b1;
  endfunction

  // report queue
  logic ready_en_q;
  logic queue_ready;
  logic head_valid;
  logic pop;
  jv_loss_t head;
  logic [$bits(jv_loss_t)-1:0] head_bits;
  logic [COUNT_W-1:0] queue_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  assign loss_ready_o = ready_en_q && queue_ready;

  jv_fifo #(
      .WIDTH($bits(jv_loss_t)),
      .DEPTH(LOSS_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (loss_valid_i && loss_ready_o),
      .in_ready_o (queue_ready),
      .in_data_i  (loss_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head_bits),
      .count_o    (queue_count)
  );

  assign head = jv_loss_t'(head_bits);

  // frame window, from frame_begin_i through the verdict
  logic open_q;
  logic window;
  logic link_accept;

  assign window = frame_begin_i || open_q;
  assign link_accept = verdict_valid_i && !verdict_reject_i && desc_i.mode == MODE_LINK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (frame_begin_i) begin
      open_q <= 1'b1;
    end else if (verdict_valid_i) begin
      open_q <= 1'b0;
    end
  end

  // frame history and the last intra frame
  jv_hist_t [HIST_LEN-1:0] hist_q;
  logic [HIST_LEN-1:0][FRAME_NUM_W-1:0] number_q;
  logic [HIST_LEN-1:0][RECIP_W-1:0] recip_q;
  logic [AGE_W-1:0] intra_age_q;
  logic [HIST_LEN-1:0] usable;
  logic [MCU_W-1:0] new_slice_rows;
  logic [VROWS_W-1:0] new_vrows;

  assign new_slice_rows = desc_i.rows_per_slice < desc_i.mcu_rows ? desc_i.rows_per_slice
      : desc_i.mcu_rows;
  assign new_vrows = VROWS_W'((MCU_W'(desc_i.vrange) + MCU_W'(MB_SIZE - 1)) >> $clog2(MB_SIZE));

  always_comb begin
    for (int e = 0; e < HIST_LEN; e++) begin
      usable[e] = hist_q[e].valid && hist_q[e].age != AGE_MAX;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
      number_q <= '0;
      recip_q <= '0;
      intra_age_q <= AGE_MAX;
    end else if (verdict_valid_i) begin
      intra_age_q <= link_accept && accept_intra_i ? '0 : age_next(intra_age_q);
      if (link_accept) begin
        for (int e = 1; e < HIST_LEN; e++) begin
          hist_q[e] <= hist_q[e-1];
          hist_q[e].age <= age_next(hist_q[e-1].age);
          number_q[e] <= number_q[e-1];
          recip_q[e] <= recip_q[e-1];
        end
        hist_q[0] <= '{
            valid: 1'b1,
            age: '0,
            rows: desc_i.mcu_rows,
            slice_rows: new_slice_rows,
            vrows: new_vrows,
            intra: accept_intra_i
        };
        number_q[0] <= desc_i.frame_num;
        recip_q[0] <= RECIP[new_slice_rows[ROW_W-1:0]];
      end else begin
        for (int e = 0; e < HIST_LEN; e++) begin
          hist_q[e].age <= age_next(hist_q[e].age);
        end
      end
    end
  end

  // a report is reserved for a cycle before it is taken, so that busy_o has held off any
  // frame start in the cycle before; after each report one cycle is left free for a start
  loss_state_e state_q;
  logic gap_q;
  logic reserve;
  logic reserved_q;
  logic take;

  assign reserve = head_valid && state_q == L_IDLE && !gap_q && !window;
  assign take = reserve && reserved_q;
  assign pop = take;

  // first stage: distance and matching entry, from the queue head
  logic [LOSS_SW-1:0] slice_q;
  logic header_q;
  logic [AGE_W-1:0] dist_q;
  logic [HIST_LEN-1:0] match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= 1'b0;
    end else begin
      reserved_q <= reserve;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve) begin
      slice_q  <= head.slice;
      header_q <= head.header;
      dist_q   <= desc_i.frame_num - head.frame;
      for (int e = 0; e < HIST_LEN; e++) begin
        match_q[e] <= usable[e] && number_q[e] == head.frame;
      end
    end
  end

  // second stage: placement and the first row of the slice
  logic [IDX_W-1:0] match_index;
  logic [HIST_LEN-1:0] older;
  logic [ROW_W-1:0] match_slice_rows;

  always_comb begin
    match_index = '0;
    for (int e = 0; e < HIST_LEN; e++) begin
      if (match_q[e]) begin
        match_index = IDX_W'(e);
      end
      older[e] = !usable[e] || dist_q > hist_q[e].age;
    end
  end

  assign match_slice_rows = ROW_W'(hist_q[match_index].slice_rows);

  logic empty_q;
  logic ahead_q;
  logic matched_q;
  logic beyond_q;
  logic before_intra_q;
  logic [IDX_W-1:0] index_q;
  logic [PROD_W-1:0] first_q;
  logic [ROW_W-1:0] slice_rows_q;
  logic [ROW_W-1:0] last_row_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      empty_q <= !hist_q[0].valid;
      ahead_q <= dist_q[AGE_W-1];
      matched_q <= match_q != '0;
      beyond_q <= &older;
      before_intra_q <= dist_q > intra_age_q;
      index_q <= match_index;
      first_q <= PROD_W'(slice_q) * PROD_W'(match_slice_rows);
      slice_rows_q <= match_slice_rows;
      last_row_q <= ROW_W'(hist_q[match_index].rows - 1'b1);
    end
  end

  // third stage: slice rows, outcome, and the first widening step
  logic past;
  logic [SUM_W-1:0] slice_end;
  logic [ROW_W-1:0] slice_first;
  logic [ROW_W-1:0] slice_last;
  logic widen;
  logic apply_intra;
  logic apply_clear_all;
  logic apply_mark;
  logic apply_err;
  logic apply_lost_hdr;

  assign past = first_q > PROD_W'(last_row_q);
  assign slice_end = SUM_W'(first_q) + SUM_W'(slice_rows_q) - 1'b1;
  assign slice_first = ROW_W'(first_q);
  assign slice_last = slice_end > SUM_W'(last_row_q) ? last_row_q : ROW_W'(slice_end);

  always_comb begin
    widen = 1'b0;
    apply_intra = 1'b0;
    apply_clear_all = 1'b0;
    apply_mark = 1'b0;
    apply_err = 1'b0;
    apply_lost_hdr = 1'b0;
    if (empty_q) begin
      // nothing to place against
    end else if (ahead_q || (matched_q && !header_q && past)) begin
      apply_err = 1'b1;
    end else if (matched_q) begin
      if (index_q == '0) begin
        apply_mark = !header_q;
        apply_intra = header_q;
        apply_lost_hdr = header_q;
      end else if (before_intra_q) begin
        apply_lost_hdr = header_q;
      end else begin
        widen = !header_q;
        apply_intra = header_q;
        apply_clear_all = header_q;
        apply_lost_hdr = header_q;
      end
    end else if (!beyond_q) begin
      apply_err = 1'b1;
    end else if (before_intra_q) begin
      apply_lost_hdr = header_q;
    end else begin
      apply_intra = 1'b1;
      apply_clear_all = 1'b1;
      apply_lost_hdr = header_q;
    end
  end

  // widening through entry g: add, reciprocal, and back to the end of the slice
  logic [IDX_W-1:0] step_q;
  logic [IDX_W-1:0] step_index;
  logic [ROW_W-1:0] low_q;
  logic [ROW_W-1:0] high_q;
  logic [ROW_W-1:0] step_low;
  logic [ROW_W-1:0] step_high;
  logic [ROW_W-1:0] step_vrows;
  logic [ROW_W:0] add_high;
  logic [ROW_W-1:0] low_next;
  logic [ROW_W-1:0] dilated_q;
  logic [ROW_W-1:0] quotient_q;
  logic [QUOT_W-1:0] product;
  logic [END_W-1:0] back_end;
  logic [ROW_W-1:0] back_high;

  // the first step starts from the slice rows in the same cycle
  assign step_index = state_q != L_ROWS ? step_q : index_q == '0 ? '0 : index_q - 1'b1;
  assign step_low = state_q == L_ROWS ? slice_first : low_q;
  assign step_high = state_q == L_ROWS ? slice_last : high_q;
  assign step_vrows = ROW_W'(hist_q[step_index].vrows);
  assign add_high = (ROW_W + 1)'(step_high) + (ROW_W + 1)'(step_vrows);
  assign low_next = step_low > step_vrows ? step_low - step_vrows : '0;

  assign product = QUOT_W'(dilated_q) * QUOT_W'(recip_q[step_q]);
  assign back_end = (END_W'(quotient_q) + 1'b1) * END_W'(hist_q[step_q].slice_rows) - 1'b1;
  assign back_high = back_end > END_W'(last_row_q) ? last_row_q : ROW_W'(back_end);

  // results A and B, and the outcome applied at the edge that ends the report
  logic clear_q;
  logic mark_q;
  logic intra_q;
  logic clear_all_q;
  logic err_q;
  logic lost_set_q;
  logic [ROW_W-1:0] clear_first_q;
  logic [ROW_W-1:0] clear_last_q;
  logic [ROW_W-1:0] mark_first_q;
  logic [ROW_W-1:0] mark_last_q;
  logic [CYCLE_W-1:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= L_IDLE;
      gap_q <= 1'b0;
      cycles_q <= '0;
    end else begin
      gap_q <= state_q == L_APPLY;
      if (state_q != L_IDLE) begin
        cycles_q <= cycles_q + 1'b1;
      end
      unique case (state_q)
        L_IDLE: begin
          if (take) begin
            state_q  <= L_ROWS;
            cycles_q <= CYCLE_W'(2);
          end
        end
        L_ROWS:  state_q <= widen ? L_RECIP : L_APPLY;
        L_ADD:   state_q <= L_RECIP;
        L_RECIP: state_q <= L_BACK;
        L_BACK:  state_q <= step_q == '0 ? L_APPLY : L_ADD;
        default: state_q <= L_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      L_ROWS: begin
        clear_q <= widen;
        mark_q <= widen || apply_mark;
        intra_q <= apply_intra;
        clear_all_q <= apply_clear_all;
        err_q <= apply_err;
        lost_set_q <= apply_lost_hdr;
        clear_first_q <= slice_first;
        clear_last_q <= slice_last;
        mark_first_q <= slice_first;
        mark_last_q <= slice_last;
        step_q <= step_index;
        low_q <= low_next;
        dilated_q <= add_high > (ROW_W + 1)'(last_row_q) ? last_row_q : ROW_W'(add_high);
      end
      L_ADD: begin
        low_q <= low_next;
        dilated_q <= add_high > (ROW_W + 1)'(last_row_q) ? last_row_q : ROW_W'(add_high);
      end
      L_RECIP: begin
        quotient_q <= ROW_W'(product >> RECIP_SHIFT);
      end
      L_BACK: begin
        high_q <= back_high;
        if (step_q != '0) begin
          step_q <= step_q - 1'b1;
        end
        if (step_q == IDX_W'(1)) begin
          clear_first_q <= low_q;
          clear_last_q  <= back_high;
        end
        if (step_q == '0) begin
          mark_first_q <= low_q;
          mark_last_q  <= back_high;
        end
      end
      default: ;
    endcase
  end

  logic apply;

  assign apply = state_q == L_APPLY;

  always_comb begin
    clear_o = '0;
    clear_o.valid = apply && clear_q;
    clear_o.first = MCU_W'(clear_first_q);
    clear_o.last = MCU_W'(clear_last_q);
    mark_o = '0;
    mark_o.valid = apply && mark_q;
    mark_o.first = MCU_W'(mark_first_q);
    mark_o.last = MCU_W'(mark_last_q);
  end

  assign clear_all_o = apply && clear_all_q;
  assign intra_o = apply && intra_q;
  assign ev_loss_err_o = apply && err_q;
  assign ev_loss_intra_o = apply && intra_q;

  // lost-header rule, ended by the next accepted link frame, whose header resends the set
  logic lost_hdr_q;
  logic resend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_hdr_q <= 1'b0;
      resend_q   <= 1'b0;
    end else begin
      if (frame_begin_i) begin
        resend_q <= 1'b0;
      end
      if (link_accept) begin
        resend_q   <= lost_hdr_q;
        lost_hdr_q <= 1'b0;
      end
      if (apply && lost_set_q) begin
        lost_hdr_q <= 1'b1;
      end
    end
  end

  assign lost_hdr_o = lost_hdr_q;
  assign resend_o = resend_q;
  assign busy_o = state_q != L_IDLE || reserve;
  assign pending_o = head_valid || state_q != L_IDLE;

  // checks
`ifndef SYNTHESIS
  logic [IDX_W-1:0] widen_from_q;

  always_ff @(posedge clk_i) begin
    if (state_q == L_ROWS) begin
      widen_from_q <= index_q;
    end
  end

  // every step's quotient is floor(t / s)
  logic [END_W-1:0] quotient_low;
  logic [END_W-1:0] quotient_high;

  assign quotient_low  = END_W'(quotient_q) * END_W'(hist_q[step_q].slice_rows);
  assign quotient_high = quotient_low + END_W'(hist_q[step_q].slice_rows);

  // an entry is matched by its number exactly when the distance equals its age
  logic [HIST_LEN-1:0] match_by_age;

  always_comb begin
    for (int e = 0; e < HIST_LEN; e++) begin
      match_by_age[e] = usable[e] && dist_q == hist_q[e].age;
    end
  end

  for (genvar e = 1; e < HIST_LEN; e++) begin : g_history_check
    `JV_ASSERT(age_order_a,
               hist_q[e].valid |-> hist_q[e-1].valid && hist_q[e].age >= hist_q[e-1].age)
  end

  `JV_ASSERT(match_age_a, take |-> match_q == match_by_age)

  `JV_ASSERT(
      quotient_exact_a,
      state_q == L_BACK |-> quotient_low <= END_W'(dilated_q) && END_W'(dilated_q) < quotient_high)
  `JV_ASSERT(
      widen_rows_a,
      state_q inside {L_ADD, L_RECIP, L_BACK} |-> hist_q[step_q].rows == hist_q[widen_from_q].rows && !hist_q[step_q].intra)
  `JV_ASSERT(
      clear_inside_mark_a,
      clear_o.valid |-> mark_o.valid && mark_o.first <= clear_o.first && clear_o.last <= mark_o.last)
`endif

  // queue handshake
  `JV_ASSERT_HS(loss_hs_a, loss_valid_i, loss_ready_o, loss_i)
  `JV_ASSERT_NEVER(ready_full_a, loss_ready_o && queue_count == COUNT_W'(LOSS_DEPTH))
  `JV_ASSERT(ready_open_a, ready_en_q && queue_count != COUNT_W'(LOSS_DEPTH) |-> loss_ready_o)
  `JV_ASSERT(pending_queue_a, queue_count != '0 |-> pending_o)

  // window rule: no report is taken from a frame start through its verdict, and a frame starts
  // only two cycles after a cycle in which busy_o was low
  `JV_ASSERT_NEVER(take_window_a, take && window)
  `JV_ASSERT(take_reserved_a, take |-> $past(busy_o))
  `JV_ASSERT_NEVER(begin_busy_a, frame_begin_i && state_q != L_IDLE)
  `JV_ASSERT(begin_start_a, frame_begin_i |-> !$past(busy_o, 2))
  `JV_ASSERT_NEVER(verdict_busy_a, verdict_valid_i && state_q != L_IDLE)

  // widening bound, counted from the reserved cycle
  `JV_ASSERT(widen_bound_a, apply |-> cycles_q < CYCLE_W'(WIDEN_MAX_CYCLES))
  `JV_ASSERT(apply_once_a, apply |=> state_q == L_IDLE && gap_q)

  // row ranges
  `JV_ASSERT(clear_range_a,
             clear_o.valid |-> clear_o.first <= clear_o.last && clear_o.last < hist_q[0].rows)
  `JV_ASSERT(mark_range_a,
             mark_o.valid |-> mark_o.first <= mark_o.last && mark_o.last < hist_q[0].rows)
  `JV_ASSERT(dilated_range_a, state_q == L_RECIP |-> dilated_q <= last_row_q)
  `JV_ASSERT_NEVER(clear_both_a, clear_o.valid && clear_all_o)
  `JV_ASSERT_KNOWN(ready_known_a, loss_ready_o)
  `JV_ASSERT_KNOWN(busy_known_a, busy_o)

endmodule

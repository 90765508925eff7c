`include "jv_assert.svh"

module jv_regs
  import jv_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  apb_psel_i,
    input  logic                                  apb_penable_i,
    input  logic                                  apb_pwrite_i,
    input  logic      [    APB_AW-1:0]            apb_paddr_i,
    input  logic      [    APB_DW-1:0]            apb_pwdata_i,
    input  logic      [  APB_DW/8-1:0]            apb_pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes carry no meaning for these registers
    input  logic      [APB_PROT_W-1:0]            apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [    APB_DW-1:0]            apb_prdata_o,
    output logic                                  apb_pready_o,
    output logic                                  apb_pslverr_o,
    input  logic                                  loss_valid_i,
    input  logic                                  loss_ready_i,
    input  logic                                  loss_pending_i,
    input  logic                                  lost_hdr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the band's sequence number is not visible at the registers
    input  jv_band_t                              band_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  irq_o,
    output logic                                  init_done_o,
    output logic                                  sweep_valid_o,
    output logic      [   SWEEP_W-1:0]            sweep_index_o,
    input  logic                                  frame_start_i,
    input  logic                                  frame_open_i,
    output logic                                  frame_begin_o,
    output jv_desc_t                              desc_o,
    input  logic                                  rcp_rd_en_i,
    input  logic                                  rcp_rd_table_i,
    input  logic      [      UV_W-1:0]            rcp_rd_col_i,
    output logic      [           7:0][RCP_W-1:0] rcp_rd_data_o,
    input  logic                                  qt_rd_en_i,
    input  logic                                  qt_rd_table_i,
    input  logic      [COEF_IDX_W-1:0]            qt_rd_index_i,
    output logic      [       Q_W-1:0]            qt_rd_data_o,
    input  logic                                  qcol_rd_en_i,
    input  logic                                  qcol_rd_table_i,
    input  logic      [      UV_W-1:0]            qcol_rd_col_i,
    output logic      [           7:0][  Q_W-1:0] qcol_rd_data_o,
    output logic                                  qt_min_ok_o,
    output logic      [           1:0][  Q_W-1:0] qt_dc_o,
    input  logic                                  ref_buf_i,
    input  logic                                  intra_req_i,
    input  jv_event_t                             event_i,
    input  logic                                  slice_bits_valid_i,
    input  logic      [  RESULT_W-1:0]            slice_bits_i,
    input  logic                                  slice_bytes_valid_i,
    input  logic      [  RESULT_W-1:0]            slice_bytes_i,
    input  logic                                  build_cycles_valid_i,
    input  logic      [  RESULT_W-1:0]            build_cycles_i,
    input  logic                                  fb_bound_valid_i,
    input  logic      [  RESULT_W-1:0]            fb_bound_i,
    input  logic                                  build_busy_i,
    input  logic                                  set_pending_i,
    input  jv_set_e                               cur_set_i
);

  localparam int unsigned WORD_W = 4;
  localparam logic [5:0] REGION_CNT = 6'h01;
  localparam logic [1:0] REGION_QT = 2'b01;
  localparam logic [RCP_W-1:0] RCP_ONE = RCP_W'(1) << RCP_SHIFT;

  typedef struct packed {
    logic       qbank;
    logic       adapt_en;
    jv_chroma_e chroma;
    jv_mode_e   mode;
  } ctrl_t;

  // reset sweep
  logic sweep_active_q;
  logic [SWEEP_W-1:0] sweep_index_q;
  logic sweep_last;
  logic init_ready;

  assign sweep_last = sweep_active_q && &sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_last) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  // the sweep runs from reset, so the first index is written on the first
  // clock edge after the internal reset is released
  assign sweep_valid_o = sweep_active_q;
  assign sweep_index_o = sweep_index_q;
  assign init_done_o = !sweep_active_q;
  assign init_ready = !sweep_active_q || sweep_last;

  // apb transfer
  logic access;
  logic waiting;
  logic complete;
  logic pready_q;
  logic pslverr_q;
  logic long_q;
  logic bank_q;
  logic qt_read_q;
  logic qt_read_sweep_q;
  logic [APB_DW-1:0] prdata_q;

  assign access   = apb_psel_i && apb_penable_i;
  assign waiting  = access && !pready_q;
  assign complete = access && pready_q;

  // address decode
  logic [WORD_W-1:0] word;
  logic aligned;
  logic is_qt;
  logic is_cnt;
  logic hit;
  logic strobe_err;
  logic zero_err;
  logic decode_err;
  logic long_write;
  logic [QT_IDX_W-1:0] qt_index;
  logic [APB_DW-1:0] read_data;

  assign word = apb_paddr_i[WORD_W+1:2];
  assign aligned = apb_paddr_i[1:0] == 2'b00;
  assign is_qt = apb_paddr_i[APB_AW-1:APB_AW-2] == REGION_QT;
  assign is_cnt = apb_paddr_i[APB_AW-1:WORD_W+2] == REGION_CNT && word < WORD_W'(NUM_EVENTS);
  assign qt_index = apb_paddr_i[QT_IDX_W+1:2];
  assign strobe_err = apb_pwrite_i && apb_pstrb_i != '1;
  assign zero_err = apb_pwrite_i && is_qt && apb_pwdata_i[Q_W-1:0] == '0;
  assign decode_err = !aligned || !(hit || is_cnt || is_qt) || strobe_err || zero_err;
  assign long_write = apb_pwrite_i && is_qt && !decode_err;

  // control registers
  ctrl_t ctrl_q;
  logic [DIM_W-1:0] width_q;
  logic [DIM_W-1:0] height_q;
  logic [MCU_W-1:0] slice_rows_q;
  logic [BUDGET_W-1:0] budget_q;
  logic [LAMBDA_W-1:0] lambda_q;
  logic [REFRESH_W-1:0] refresh_q;
  logic [RANGE_W-1:0] hrange_q;
  logic [RANGE_W-1:0] vrange_q;
  logic [31:0] ref_base0_q;
  logic [31:0] ref_base1_q;
  logic [REF_STRIDE_W-1:0] ref_stride_q;
  logic [REF_CHROMA_W-1:0] ref_chroma_q;
  jv_event_t event_q;
  jv_event_t irq_en_q;
  jv_desc_t desc_q;
  logic [CNT_W-1:0] count_q[NUM_EVENTS];
  logic [RESULT_W-1:0] slice_bits_q;
  logic [RESULT_W-1:0] slice_bytes_q;
  logic [RESULT_W-1:0] slice_bytes_max_q;
  logic [RESULT_W-1:0] build_cycles_q;
  logic [RESULT_W-1:0] fb_bound_q;

  // read multiplexer, INIT_DONE as it stands in the completing cycle
  always_comb begin
    hit = 1'b1;
    read_data = '0;
    unique case (apb_paddr_i)
      REG_ID: read_data = ID_VALUE;
      REG_CTRL: read_data = APB_DW'(ctrl_q);
      REG_SIZE: begin
        read_data[DIM_W-1:0] = width_q;
        read_data[SIZE_HEIGHT_LSB+:DIM_W] = height_q;
      end
      REG_SLICE: read_data = APB_DW'(slice_rows_q);
      REG_BUDGET: read_data = budget_q;
      REG_LAMBDA: read_data = APB_DW'(lambda_q);
      REG_REFRESH: read_data = APB_DW'(refresh_q);
      REG_VRANGE: begin
        read_data[RANGE_W-1:0] = hrange_q;
        read_data[VRANGE_VERTICAL_LSB+:RANGE_W] = vrange_q;
      end
      REG_STATUS:
      read_data = APB_DW'({
        loss_pending_i,
        lost_hdr_i,
        intra_req_i,
        ref_buf_i,
        cur_set_i,
        set_pending_i,
        build_busy_i,
        frame_open_i,
        init_ready
      });
      REG_EVENT: read_data = APB_DW'(event_q);
      REG_IRQ_EN: read_data = APB_DW'(irq_en_q);
      REG_FRAME_NUM: read_data = APB_DW'(desc_q.frame_num);
      REG_REF_BASE0: read_data = ref_base0_q;
      REG_REF_BASE1: read_data = ref_base1_q;
      REG_REF_STRIDE: read_data = {ref_stride_q, REF_STRIDE_LSB'(0)};
      REG_REF_CHROMA: read_data = {ref_chroma_q, REF_CHROMA_LSB'(0)};
      REG_SLICE_BITS: read_data = slice_bits_q;
      REG_SLICE_BYTES: read_data = slice_bytes_q;
      REG_SLICE_BYTES_MAX: read_data = slice_bytes_max_q;
      REG_BUILD_CYCLES: read_data = build_cycles_q;
      REG_FB_BOUND: read_data = fb_bound_q;
      REG_REFRESH_POS: begin
        read_data[REFRESH_POS_FIRST_W-1:0] = band_i.first[REFRESH_POS_FIRST_W-1:0];
        read_data[REFRESH_POS_BAND_BIT] = band_i.band;
      end
      default: begin
        hit = 1'b0;
        if (is_cnt) begin
          read_data = count_q[word];
        end
      end
    endcase
  end

  // reciprocal divider
  logic div_start;
  logic div_busy;
  logic div_last;
  logic div_done_q;
  logic [RCP_W-1:0] div_quotient;

  assign div_start = waiting && long_write && !div_busy && !div_done_q;

  jv_regs_div u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .divisor_i (apb_pwdata_i[Q_W-1:0]),
      .busy_o    (div_busy),
      .last_o    (div_last),
      .quotient_o(div_quotient)
  );

  // response, one wait state at least and the divider for a quantization write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      long_q <= 1'b0;
      bank_q <= 1'b0;
      qt_read_q <= 1'b0;
      qt_read_sweep_q <= 1'b0;
      div_done_q <= 1'b0;
    end else begin
      pready_q <= waiting && init_ready && (!long_write || div_done_q || div_last);
      if (waiting) begin
        pslverr_q <= decode_err;
        long_q <= long_write;
        bank_q <= qt_index[QT_IDX_W-1];
        qt_read_q <= !apb_pwrite_i && is_qt && !decode_err;
        qt_read_sweep_q <= sweep_active_q;
      end
      if (complete || !access) begin
        div_done_q <= 1'b0;
      end else if (div_last) begin
        div_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (waiting) begin
      prdata_q <= decode_err ? '0 : read_data;
    end
  end

  // quantization store
  logic qt_lock;
  logic qt_commit;
  logic qt_wr_en;
  logic [QT_IDX_W-1:0] qt_wr_index;
  logic [Q_W-1:0] qt_wr_q;
  logic [RCP_W-1:0] qt_wr_rcp;
  logic [Q_W-1:0] qt_apb_data;

  // the lock is taken in the completing cycle, so a frame that starts while
  // the divider runs still turns the write into an error
  assign qt_lock = frame_start_i ? ctrl_q.qbank == bank_q : frame_open_i && desc_q.qbank == bank_q;
  assign qt_commit = complete && long_q && !qt_lock;

  always_comb begin
    if (sweep_active_q) begin
      qt_wr_en = 1'b1;
      qt_wr_index = sweep_index_q;
      qt_wr_q = Q_W'(1);
      qt_wr_rcp = RCP_ONE;
    end else begin
      qt_wr_en = qt_commit;
      qt_wr_index = qt_index;
      qt_wr_q = apb_pwdata_i[Q_W-1:0];
      qt_wr_rcp = div_quotient;
    end
  end

  jv_regs_qt u_qt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_en_i        (qt_wr_en),
      .wr_index_i     (qt_wr_index),
      .wr_q_i         (qt_wr_q),
      .wr_rcp_i       (qt_wr_rcp),
      .apb_rd_en_i    (waiting && !apb_pwrite_i && is_qt),
      .apb_rd_index_i (qt_index),
      .apb_rd_data_o  (qt_apb_data),
      .bank_i         (desc_q.qbank),
      .qt_rd_en_i     (qt_rd_en_i),
      .qt_rd_table_i  (qt_rd_table_i),
      .qt_rd_index_i  (qt_rd_index_i),
      .qt_rd_data_o   (qt_rd_data_o),
      .qcol_rd_en_i   (qcol_rd_en_i),
      .qcol_rd_table_i(qcol_rd_table_i),
      .qcol_rd_col_i  (qcol_rd_col_i),
      .qcol_rd_data_o (qcol_rd_data_o),
      .min_ok_o       (qt_min_ok_o),
      .dc_o           (qt_dc_o),
      .rcp_rd_en_i    (rcp_rd_en_i),
      .rcp_rd_table_i (rcp_rd_table_i),
      .rcp_rd_col_i   (rcp_rd_col_i),
      .rcp_rd_data_o  (rcp_rd_data_o)
  );

  // a read issued during the sweep returns the value the sweep leaves behind,
  // because the last entry is written in the same cycle as the last such read
  always_comb begin
    if (qt_read_q) begin
      apb_prdata_o = APB_DW'(qt_read_sweep_q ? Q_W'(1) : qt_apb_data);
    end else begin
      apb_prdata_o = prdata_q;
    end
  end

  assign apb_pready_o  = pready_q;
  assign apb_pslverr_o = pready_q && (pslverr_q || (long_q && qt_lock));

  // register writes
  logic write_ok;
  jv_event_t clear_mask;
  jv_event_t count_clear;

  assign write_ok = complete && apb_pwrite_i && !pslverr_q;

  always_comb begin
    count_clear = '0;
    for (int i = 0; i < NUM_EVENTS; i++) begin
      count_clear[i] = write_ok && is_cnt && word == WORD_W'(i);
    end
  end

  assign clear_mask = write_ok && apb_paddr_i == REG_EVENT ? apb_pwdata_i[NUM_EVENTS-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      width_q <= '0;
      height_q <= '0;
      slice_rows_q <= '0;
      budget_q <= '1;
      lambda_q <= '0;
      refresh_q <= '0;
      hrange_q <= '0;
      vrange_q <= '0;
      ref_base0_q <= '0;
      ref_base1_q <= '0;
      ref_stride_q <= '0;
      ref_chroma_q <= '0;
      irq_en_q <= '0;
    end else if (write_ok) begin
      unique case (apb_paddr_i)
        REG_CTRL: ctrl_q <= ctrl_t'(apb_pwdata_i[$bits(ctrl_t)-1:0]);
        REG_SIZE: begin
          width_q  <= apb_pwdata_i[DIM_W-1:0];
          height_q <= apb_pwdata_i[SIZE_HEIGHT_LSB+:DIM_W];
        end
        REG_SLICE: slice_rows_q <= apb_pwdata_i[MCU_W-1:0];
        REG_BUDGET: budget_q <= apb_pwdata_i;
        REG_LAMBDA: lambda_q <= apb_pwdata_i[LAMBDA_W-1:0];
        REG_REFRESH: refresh_q <= apb_pwdata_i[REFRESH_W-1:0];
        REG_VRANGE: begin
          hrange_q <= apb_pwdata_i[RANGE_W-1:0];
          vrange_q <= apb_pwdata_i[VRANGE_VERTICAL_LSB+:RANGE_W];
        end
        REG_IRQ_EN: irq_en_q <= apb_pwdata_i[NUM_EVENTS-1:0];
        REG_REF_BASE0: ref_base0_q <= apb_pwdata_i;
        REG_REF_BASE1: ref_base1_q <= apb_pwdata_i;
        REG_REF_STRIDE: ref_stride_q <= apb_pwdata_i[APB_DW-1:REF_STRIDE_LSB];
        REG_REF_CHROMA: ref_chroma_q <= apb_pwdata_i[APB_DW-1:REF_CHROMA_LSB];
        default: ;
      endcase
    end
  end

  // events, a loss report counted at its transfer
  logic loss_fire;
  jv_event_t events;

  assign loss_fire = loss_valid_i && loss_ready_i;

  always_comb begin
    events = event_i;
    events[EV_LOSS] = event_i[EV_LOSS] || loss_fire;
  end

  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      event_q <= (event_q & ~clear_mask) | events;
      irq_q   <= |(event_q & irq_en_q);
    end
  end

  assign irq_o = irq_q;

  // event counters, a clear in the cycle of an event leaves that event counted
  for (genvar i = 0; i < NUM_EVENTS; i++) begin : g_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (count_clear[i]) begin
        count_q[i] <= CNT_W'(events[i]);
      end else if (events[i] && !(&count_q[i])) begin
        count_q[i] <= count_q[i] + 1'b1;
      end
    end
  end

  // unit results
  logic slice_bytes_max_clear;

  assign slice_bytes_max_clear = write_ok && apb_paddr_i == REG_SLICE_BYTES_MAX;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_bits_q <= '0;
      slice_bytes_q <= '0;
      slice_bytes_max_q <= '0;
      build_cycles_q <= '0;
      fb_bound_q <= '0;
    end else begin
      if (slice_bits_valid_i) begin
        slice_bits_q <= slice_bits_i;
      end
      if (slice_bytes_valid_i) begin
        slice_bytes_q <= slice_bytes_i;
      end
      if (slice_bytes_max_clear) begin
        slice_bytes_max_q <= slice_bytes_valid_i ? slice_bytes_i : '0;
      end else if (slice_bytes_valid_i && slice_bytes_i > slice_bytes_max_q) begin
        slice_bytes_max_q <= slice_bytes_i;
      end
      if (build_cycles_valid_i) begin
        build_cycles_q <= build_cycles_i;
      end
      if (fb_bound_valid_i) begin
        fb_bound_q <= fb_bound_i;
      end
    end
  end

  // frame descriptor
  logic wide_mcu;
  logic tall_mcu;
  logic [MCU_W-1:0] columns_narrow;
  logic [MCU_W-1:0] columns_wide;
  logic [MCU_W-1:0] rows_short;
  logic [MCU_W-1:0] rows_tall;
  logic [FRAME_NUM_W-1:0] next_frame_q;
  logic frame_begin_q;
  jv_desc_t desc_d;

  assign wide_mcu = ctrl_q.chroma inside {CF_420, CF_422};
  assign tall_mcu = ctrl_q.chroma == CF_420;

  // ceiling division by the mcu size
  assign columns_narrow = width_q[DIM_W-1:3] + MCU_W'(|width_q[2:0]);
  assign columns_wide = MCU_W'(width_q[DIM_W-1:4]) + MCU_W'(|width_q[3:0]);
  assign rows_short = height_q[DIM_W-1:3] + MCU_W'(|height_q[2:0]);
  assign rows_tall = MCU_W'(height_q[DIM_W-1:4]) + MCU_W'(|height_q[3:0]);

  always_comb begin
    desc_d = '0;
    desc_d.mode = ctrl_q.mode;
    desc_d.chroma = ctrl_q.chroma;
    desc_d.adapt_en = ctrl_q.adapt_en;
    desc_d.qbank = ctrl_q.qbank;
    desc_d.width = width_q;
    desc_d.height = height_q;
    desc_d.mcu_cols = wide_mcu ? columns_wide : columns_narrow;
    desc_d.mcu_rows = tall_mcu ? rows_tall : rows_short;
    desc_d.rows_per_slice = slice_rows_q;
    desc_d.budget = budget_q;
    desc_d.lambda = lambda_q;
    desc_d.refresh_w = refresh_q;
    desc_d.hrange = hrange_q;
    desc_d.vrange = vrange_q;
    desc_d.frame_num = next_frame_q;
    desc_d.ref_base0 = ref_base0_q;
    desc_d.ref_base1 = ref_base1_q;
    desc_d.ref_stride = ref_stride_q;
    desc_d.ref_chroma = ref_chroma_q;
    desc_d.valid = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
      next_frame_q <= '0;
      frame_begin_q <= 1'b0;
    end else begin
      frame_begin_q <= frame_start_i;
      if (frame_start_i) begin
        desc_q <= desc_d;
        next_frame_q <= next_frame_q + 1'b1;
      end
    end
  end

  assign desc_o = desc_q;
  assign frame_begin_o = frame_begin_q;

  // checks
  `JV_ASSERT(apb_setup_a, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  `JV_ASSERT(apb_enable_sel_a, apb_penable_i |-> apb_psel_i)
  `JV_ASSERT(apb_hold_a, waiting |=> access && $stable
                         ({apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i}))
  `JV_ASSERT(apb_end_a, complete |=> !apb_penable_i)
  `JV_ASSERT_NEVER(ready_idle_a, apb_pready_o && !access)
  `JV_ASSERT_NEVER(sweep_commit_a, sweep_active_q && qt_commit)
  `JV_ASSERT_NEVER(loss_init_a, loss_fire && !init_done_o)
  `JV_ASSERT_NEVER(refresh_first_a, |band_i.first[MCU_W-1:REFRESH_POS_FIRST_W])
  `JV_ASSERT_KNOWN(pready_known_a, apb_pready_o)
  `JV_ASSERT_KNOWN(irq_known_a, irq_o)

`ifndef SYNTHESIS
  // quotient against the definition of RCP(Q)
  logic [31:0] rcp_dividend;
  logic [31:0] rcp_low;
  logic [31:0] rcp_high;

  assign rcp_dividend = 32'(RCP_ONE) + 32'(apb_pwdata_i[Q_W-1:1]);
  assign rcp_low = 32'(div_quotient) * 32'(apb_pwdata_i[Q_W-1:0]);
  assign rcp_high = rcp_low + 32'(apb_pwdata_i[Q_W-1:0]);

  `JV_ASSERT(rcp_exact_a, qt_commit |-> rcp_low <= rcp_dividend && rcp_dividend < rcp_high)
`endif

endmodule

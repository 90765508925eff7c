package jv_pkg;

  // bus widths
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;
  localparam int unsigned APB_PROT_W = 3;
  localparam int unsigned REC_DW = 128;
  localparam int unsigned BS_DW = 64;
  localparam int unsigned BS_KW = BS_DW / 8;
  localparam int unsigned BS_UW = 32;
  localparam int unsigned AXI_AW = 40;
  localparam int unsigned AXI_DW = 128;
  localparam int unsigned AXI_IDW = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned LOSS_FW = 16;
  localparam int unsigned LOSS_SW = 9;

  // axi4 attribute values
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_BEAT = AXI_SIZE_W'($clog2(AXI_DW / 8));
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;

  // frame geometry
  localparam int unsigned MAX_WIDTH = 4096;
  localparam int unsigned MAX_HEIGHT = 2176;
  localparam int unsigned DIM_W = 13;
  localparam int unsigned MCU_W = 10;
  localparam int unsigned MAX_MB_ROWS = MAX_HEIGHT / 16;
  localparam int unsigned SLICE_W = 9;
  localparam int unsigned MCU_IDX_W = 18;
  localparam int unsigned FRAME_NUM_W = 16;
  localparam int unsigned MAX_BLOCKS = 6;
  localparam int unsigned BLK_W = 3;
  localparam int unsigned BEAT_W = 7;

  // samples and coefficients
  localparam int unsigned PIX_W = 8;
  localparam int unsigned COEF_W = 12;
  localparam int unsigned DCT_K_W = 19;
  localparam int unsigned DCT_K_FRAC = 17;
  localparam int unsigned DCT_R_W = 20;
  localparam int unsigned DCT_F_W = 20;
  localparam int unsigned DCT_F_FRAC = 8;
  localparam int unsigned UV_W = 3;
  localparam int unsigned COEF_IDX_W = 2 * UV_W;
  localparam int unsigned Q_W = 8;
  localparam int unsigned QT_IDX_W = 8;
  localparam int unsigned RCP_W = 21;
  localparam int unsigned RCP_SHIFT = 20;
  localparam int unsigned QUANT_SHIFT = RCP_SHIFT + DCT_F_FRAC;

  // huffman tables
  localparam int unsigned NUM_TABLES = 5;
  localparam int unsigned TBL_W = 3;
  localparam int unsigned SYM_W = 8;
  localparam int unsigned CODE_W = 16;
  localparam int unsigned CLEN_W = 5;
  localparam int unsigned EXTRA_W = 16;
  localparam int unsigned LEN_LANES = 4;
  localparam int unsigned LEN_LAT = 2;
  localparam int unsigned DHT_TABLES = 4;
  localparam int unsigned DHT_TBL_W = 2;
  localparam int unsigned DHT_IDX_W = 8;
  localparam int unsigned DHT_BYTE_W = 8;
  localparam int unsigned HIST_DEPTH = 256;
  localparam int unsigned HIST_CNT_W = 24;
  localparam int unsigned DC_SYMS = 12;
  localparam int unsigned AC_SYMS = 162;
  localparam int unsigned SIDE_SYMS = 64;

  // code table and DHT store layouts, tables in jv_table_e order
  localparam int unsigned CODE_ENTRIES = 2 * DC_SYMS + 2 * AC_SYMS + SIDE_SYMS;
  localparam int unsigned CODE_INDEX_W = $clog2(CODE_ENTRIES);
  localparam int unsigned CODE_BASE_DC_LUMA = 0;
  localparam int unsigned CODE_BASE_AC_LUMA = DC_SYMS;
  localparam int unsigned CODE_BASE_DC_CHROMA = DC_SYMS + AC_SYMS;
  localparam int unsigned CODE_BASE_AC_CHROMA = 2 * DC_SYMS + AC_SYMS;
  localparam int unsigned CODE_BASE_SIDE = 2 * DC_SYMS + 2 * AC_SYMS;
  localparam int unsigned DHT_BITS = CODE_W;
  localparam int unsigned DHT_DC_BYTES = DHT_BITS + DC_SYMS;
  localparam int unsigned DHT_AC_BYTES = DHT_BITS + AC_SYMS;
  localparam int unsigned DHT_ENTRIES = 2 * DHT_DC_BYTES + 2 * DHT_AC_BYTES;
  localparam int unsigned DHT_ADDR_W = $clog2(DHT_ENTRIES);
  localparam int unsigned DHT_BASE_DC_LUMA = 0;
  localparam int unsigned DHT_BASE_AC_LUMA = DHT_DC_BYTES;
  localparam int unsigned DHT_BASE_DC_CHROMA = DHT_DC_BYTES + DHT_AC_BYTES;
  localparam int unsigned DHT_BASE_AC_CHROMA = 2 * DHT_DC_BYTES + DHT_AC_BYTES;

  // link mode macroblocks
  localparam int unsigned MB_SIZE = 16;
  localparam int unsigned MB_BLOCKS = 6;
  localparam int unsigned LUMA_BLOCKS = 4;
  localparam int unsigned PART_BEATS = 24;
  localparam int unsigned PART_BEAT_W = 5;
  localparam int unsigned LUMA_BEATS = 16;
  localparam int unsigned LINK_BEATS = 3 * PART_BEATS;
  localparam int unsigned MV_W = 16;
  localparam int unsigned MVD_W = 10;
  localparam int unsigned RESID_W = PIX_W + 1;
  localparam int unsigned DEQ_W = 13;
  localparam int unsigned INV_H_W = 20;
  localparam int unsigned INV_W = 17;
  localparam int unsigned INV_FIRST_SHIFT = 13;
  localparam int unsigned INV_SECOND_SHIFT = 24;
  localparam int unsigned SAD_W = 14;
  localparam int unsigned SSD_W = 25;
  localparam int unsigned COST_W = 32;
  localparam int unsigned COST_SSD_SHIFT = 4;
  localparam int unsigned LINK_QT_MIN = 2;
  localparam int unsigned LINK_HEADER_BYTES = 8;
  localparam int unsigned LINK_TRAILER_BYTES = 8;
  localparam int unsigned LINK_OVERHEAD_BITS = 8 * (LINK_HEADER_BYTES + LINK_TRAILER_BYTES) + 7;
  localparam int unsigned SET_ID_W = 8;
  localparam logic [7:0] LINK_SYNC0 = 8'h4A;
  localparam logic [7:0] LINK_SYNC1 = 8'h56;
  localparam logic [7:0] LINK_KIND_HEADER = 8'h00;
  localparam logic [7:0] LINK_KIND_SLICE = 8'h01;

  // side table symbols
  localparam logic [SYM_W-1:0] SIDE_TYPE_BASE = 8'd0;
  localparam logic [SYM_W-1:0] SIDE_MODE_BASE = 8'd4;
  localparam logic [SYM_W-1:0] SIDE_MVD_BASE = 8'd8;

  // reference buffers and write bursts
  localparam int unsigned REF_STRIDE_LSB = 8;
  localparam int unsigned REF_STRIDE_W = 32 - REF_STRIDE_LSB;
  localparam int unsigned REF_CHROMA_LSB = 7;
  localparam int unsigned REF_CHROMA_W = 32 - REF_CHROMA_LSB;
  localparam int unsigned LUMA_TILE_SHIFT = 8;
  localparam int unsigned CHROMA_TILE_SHIFT = 7;
  localparam int unsigned CHROMA_TILE_BEATS = 8;
  localparam int unsigned MAX_OUTSTANDING = 4;

  // budgets and counters
  localparam int unsigned BUDGET_W = 32;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned RESULT_W = 32;
  localparam int unsigned SWEEP_LEN = 256;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_LEN);

  // record header fields
  localparam int unsigned HDR_SOF_BIT = 0;
  localparam int unsigned HDR_X_LSB = 16;
  localparam int unsigned HDR_Y_LSB = 32;
  localparam int unsigned HDR_MVX_LSB = 64;
  localparam int unsigned HDR_MVY_LSB = 80;

  // register map
  localparam logic [APB_AW-1:0] REG_ID = 12'h000;
  localparam logic [APB_AW-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_AW-1:0] REG_SIZE = 12'h008;
  localparam logic [APB_AW-1:0] REG_SLICE = 12'h00C;
  localparam logic [APB_AW-1:0] REG_BUDGET = 12'h010;
  localparam logic [APB_AW-1:0] REG_LAMBDA = 12'h014;
  localparam logic [APB_AW-1:0] REG_REFRESH = 12'h018;
  localparam logic [APB_AW-1:0] REG_VRANGE = 12'h01C;
  localparam logic [APB_AW-1:0] REG_STATUS = 12'h020;
  localparam logic [APB_AW-1:0] REG_EVENT = 12'h024;
  localparam logic [APB_AW-1:0] REG_IRQ_EN = 12'h028;
  localparam logic [APB_AW-1:0] REG_FRAME_NUM = 12'h02C;
  localparam logic [APB_AW-1:0] REG_REF_BASE0 = 12'h030;
  localparam logic [APB_AW-1:0] REG_REF_BASE1 = 12'h034;
  localparam logic [APB_AW-1:0] REG_REF_STRIDE = 12'h038;
  localparam logic [APB_AW-1:0] REG_REF_CHROMA = 12'h03C;
  localparam logic [APB_AW-1:0] REG_SLICE_BITS = 12'h080;
  localparam logic [APB_AW-1:0] REG_SLICE_BYTES = 12'h084;
  localparam logic [APB_AW-1:0] REG_SLICE_BYTES_MAX = 12'h088;
  localparam logic [APB_AW-1:0] REG_BUILD_CYCLES = 12'h08C;
  localparam logic [APB_AW-1:0] REG_FB_BOUND = 12'h090;
  localparam logic [APB_AW-1:0] REG_REFRESH_POS = 12'h094;
  localparam logic [31:0] ID_VALUE = 32'h4A56_0100;

  // register fields
  localparam int unsigned SIZE_HEIGHT_LSB = 16;
  localparam int unsigned LAMBDA_W = 16;
  localparam int unsigned REFRESH_W = 8;
  localparam int unsigned RANGE_W = 8;
  localparam int unsigned VRANGE_VERTICAL_LSB = 16;
  localparam int unsigned REFRESH_POS_FIRST_W = 8;
  localparam int unsigned REFRESH_POS_BAND_BIT = 8;

  typedef enum logic [0:0] {
    MODE_JPEG = 1'b0,
    MODE_LINK = 1'b1
  } jv_mode_e;

  typedef enum logic [1:0] {
    CF_GRAY = 2'd0,
    CF_420  = 2'd1,
    CF_422  = 2'd2,
    CF_444  = 2'd3
  } jv_chroma_e;

  typedef enum logic [TBL_W-1:0] {
    TBL_DC_LUMA   = 3'd0,
    TBL_AC_LUMA   = 3'd1,
    TBL_DC_CHROMA = 3'd2,
    TBL_AC_CHROMA = 3'd3,
    TBL_SIDE      = 3'd4
  } jv_table_e;

  // bit positions of the EVENT register and of jv_event_t
  typedef enum int unsigned {
    EV_SHORT_REC  = 0,
    EV_LONG_REC   = 1,
    EV_ORDER      = 2,
    EV_CUT_SHORT  = 3,
    EV_EXTRA_REC  = 4,
    EV_PARITY     = 5,
    EV_REJECT     = 6,
    EV_FALLBACK   = 7,
    EV_LOSS       = 8,
    EV_FRAME_DONE = 9,
    EV_BUILD_DONE = 10,
    EV_AXI_ERR    = 11,
    EV_LOSS_ERR   = 12,
    EV_LOSS_INTRA = 13,
    NUM_EVENTS    = 14
  } jv_event_bit_e;

  typedef logic [NUM_EVENTS-1:0] jv_event_t;

  typedef struct packed {
    jv_mode_e                mode;
    jv_chroma_e              chroma;
    logic                    adapt_en;
    logic                    qbank;
    logic [DIM_W-1:0]        width;
    logic [DIM_W-1:0]        height;
    logic [MCU_W-1:0]        mcu_cols;
    logic [MCU_W-1:0]        mcu_rows;
    logic [MCU_W-1:0]        rows_per_slice;
    logic [BUDGET_W-1:0]     budget;
    logic [LAMBDA_W-1:0]     lambda;
    logic [REFRESH_W-1:0]    refresh_w;
    logic [RANGE_W-1:0]      hrange;
    logic [RANGE_W-1:0]      vrange;
    logic [FRAME_NUM_W-1:0]  frame_num;
    logic [31:0]             ref_base0;
    logic [31:0]             ref_base1;
    logic [REF_STRIDE_W-1:0] ref_stride;
    logic [REF_CHROMA_W-1:0] ref_chroma;
    logic                    valid;
  } jv_desc_t;

  // link macroblock types, in tie-break order
  typedef enum logic [1:0] {
    MB_SKIP     = 2'd0,
    MB_INTER    = 2'd1,
    MB_INTRA    = 2'd2,
    MB_FALLBACK = 2'd3
  } jv_mb_type_e;

  typedef enum logic [1:0] {
    IM_DC         = 2'd0,
    IM_HORIZONTAL = 2'd1,
    IM_VERTICAL   = 2'd2,
    IM_GRADIENT   = 2'd3
  } jv_intra_mode_e;

  // candidates that pass through the transform
  typedef enum logic [1:0] {
    CAND_JPEG     = 2'd0,
    CAND_INTER    = 2'd1,
    CAND_INTRA    = 2'd2,
    CAND_FALLBACK = 2'd3
  } jv_cand_e;

  // record header beat
  typedef struct packed {
    logic               sof;
    logic [MCU_W-1:0]   mcu_x;
    logic [MCU_W-1:0]   mcu_y;
    logic signed [15:0] mv_x;
    logic signed [15:0] mv_y;
  } jv_rec_hdr_t;

  // one MCU job from jv_mbuf to jv_md
  typedef enum logic [1:0] {
    JOB_MCU   = 2'd0,
    JOB_FILL  = 2'd1,
    JOB_ABORT = 2'd2,
    JOB_DROP  = 2'd3
  } jv_job_kind_e;

  typedef struct packed {
    jv_job_kind_e       kind;
    logic               slot;
    logic [MCU_W-1:0]   mcu_x;
    logic [MCU_W-1:0]   mcu_y;
    logic               first_in_slice;
    logic               last_in_row;
    logic               last_in_slice;
    logic               last_in_frame;
    logic signed [15:0] mv_x;
    logic signed [15:0] mv_y;
  } jv_job_t;

  // coded MCU handed from jv_md to jv_sym
  // a dropped MB is a link position after its slice ended early, coded as nothing
  typedef enum logic [2:0] {
    MCU_CODED    = 3'd0,
    MCU_FALLBACK = 3'd1,
    MCU_FILL     = 3'd2,
    MCU_ABORT    = 3'd3,
    MCU_DROP     = 3'd4
  } jv_mcu_kind_e;

  typedef struct packed {
    jv_mcu_kind_e                     kind;
    logic                             slot;
    logic [MCU_W-1:0]                 mcu_y;
    logic                             dflt_set;
    logic                             first_in_slice;
    logic                             first_in_row;
    logic                             last_in_row;
    logic                             last_in_slice;
    logic                             last_in_frame;
    jv_mb_type_e                      mb_type;
    logic signed [MVD_W-1:0]          mvd_x;
    logic signed [MVD_W-1:0]          mvd_y;
    jv_intra_mode_e [LUMA_BLOCKS-1:0] modes;
  } jv_mcu_info_t;

  // MB rows first to last of the reference, marked invalid
  typedef struct packed {
    logic             valid;
    logic [MCU_W-1:0] first;
    logic [MCU_W-1:0] last;
  } jv_rows_t;

  // recovery: report queue, frame history and refresh records
  localparam int unsigned LOSS_DEPTH = 4;
  localparam int unsigned HIST_LEN = 5;
  localparam int unsigned AGE_W = FRAME_NUM_W;
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(2 ** (AGE_W - 1));
  localparam int unsigned VROWS_W = 5;
  localparam int unsigned SEQ_W = 10;
  localparam int unsigned MAX_MB_COLS = MAX_WIDTH / 16;
  localparam int unsigned WIDEN_MAX_CYCLES = 16;

  // one loss report as it crosses the loss-report port
  typedef struct packed {
    logic [LOSS_FW-1:0] frame;
    logic [LOSS_SW-1:0] slice;
    logic               header;
  } jv_loss_t;

  // one accepted link frame of the history
  typedef struct packed {
    logic               valid;
    logic [AGE_W-1:0]   age;
    logic [MCU_W-1:0]   rows;
    logic [MCU_W-1:0]   slice_rows;
    logic [VROWS_W-1:0] vrows;
    logic               intra;
  } jv_hist_t;

  // refresh state of the frame being coded
  typedef struct packed {
    logic             band;
    logic [MCU_W-1:0] first;
    logic [SEQ_W-1:0] seq;
  } jv_band_t;

  // reconstruction slot handed from jv_md to jv_recw
  typedef struct packed {
    logic             slot;
    logic             buffer;
    logic [MCU_W-1:0] mb_x;
    logic [MCU_W-1:0] mb_y;
    logic             last_in_frame;
  } jv_recon_info_t;

  // transform tag, carried through jv_xfm unchanged
  typedef struct packed {
    logic [BLK_W-1:0] block;
    logic             chroma;
    logic             last_block;
    logic             inverse;
    jv_cand_e         cand;
  } jv_xfm_tag_t;

  // symbol stream from jv_sym to jv_pack
  typedef enum logic [1:0] {
    SK_CODE    = 2'd0,
    SK_ROW_END = 2'd1,
    SK_ABORT   = 2'd2,
    SK_RAW     = 2'd3
  } jv_sym_kind_e;

  typedef struct packed {
    jv_sym_kind_e       kind;
    jv_table_e          table_id;
    logic [SYM_W-1:0]   symbol;
    logic [EXTRA_W-1:0] extra;
    logic [CLEN_W-1:0]  extra_len;
    logic               mcu_last;
    logic               slice_last;
    logic               frame_last;
  } jv_sym_t;

  // output packet kinds in TUSER
  typedef enum logic [3:0] {
    PKT_JPEG_HEADER = 4'd0,
    PKT_JPEG_SLICE  = 4'd1,
    PKT_LINK_HEADER = 4'd2,
    PKT_LINK_SLICE  = 4'd3
  } jv_pkt_kind_e;

  typedef struct packed {
    logic [2:0]             rsvd;
    logic [SLICE_W-1:0]     slice;
    logic [FRAME_NUM_W-1:0] frame_num;
    jv_pkt_kind_e           kind;
  } jv_tuser_t;

  // table sets selectable in jv_huff
  typedef enum logic [1:0] {
    SET_DEFAULT = 2'd0,
    SET_HALF0   = 2'd1,
    SET_HALF1   = 2'd2
  } jv_set_e;

  function automatic logic [BLK_W-1:0] blocks_per_mcu(jv_chroma_e cf);
    logic [BLK_W-1:0] blocks;
    unique case (cf)
      CF_GRAY: blocks = 3'd1;
      CF_420:  blocks = 3'd6;
      CF_422:  blocks = 3'd4;
      default: blocks = 3'd3;
    endcase
    return blocks;
  endfunction

  function automatic logic [BEAT_W-1:0] beats_per_mcu(jv_chroma_e cf);
    logic [BEAT_W-1:0] beats;
    unique case (cf)
      CF_GRAY: beats = BEAT_W'(4);
      CF_420:  beats = BEAT_W'(24);
      CF_422:  beats = BEAT_W'(16);
      default: beats = BEAT_W'(12);
    endcase
    return beats;
  endfunction

  // sample beats of a record in the frame's mode
  function automatic logic [BEAT_W-1:0] beats_per_record(jv_mode_e mode, jv_chroma_e cf);
    logic [BEAT_W-1:0] beats;
    if (mode == MODE_LINK) begin
      beats = BEAT_W'(LINK_BEATS);
    end else begin
      beats = beats_per_mcu(cf);
    end
    return beats;
  endfunction

  function automatic logic block_is_chroma(jv_chroma_e cf, logic [BLK_W-1:0] blk);
    logic chroma;
    unique case (cf)
      CF_GRAY: chroma = 1'b0;
      CF_420:  chroma = blk >= 3'd4;
      CF_422:  chroma = blk >= 3'd2;
      default: chroma = blk >= 3'd1;
    endcase
    return chroma;
  endfunction

  // zigzag position to natural index
  function automatic logic [5:0] natural_index(logic [5:0] zigzag);
    logic [63:0][5:0] order;
    order = {
      6'd63,
      6'd62,
      6'd55,
      6'd47,
      6'd54,
      6'd61,
      6'd60,
      6'd53,
      6'd46,
      6'd39,
      6'd31,
      6'd38,
      6'd45,
      6'd52,
      6'd59,
      6'd58,
      6'd51,
      6'd44,
      6'd37,
      6'd30,
      6'd23,
      6'd15,
      6'd22,
      6'd29,
      6'd36,
      6'd43,
      6'd50,
      6'd57,
      6'd56,
      6'd49,
      6'd42,
      6'd35,
      6'd28,
      6'd21,
      6'd14,
      6'd7,
      6'd6,
      6'd13,
      6'd20,
      6'd27,
      6'd34,
      6'd41,
      6'd48,
      6'd40,
      6'd33,
      6'd26,
      6'd19,
      6'd12,
      6'd5,
      6'd4,
      6'd11,
      6'd18,
      6'd25,
      6'd32,
      6'd24,
      6'd17,
      6'd10,
      6'd3,
      6'd2,
      6'd9,
      6'd16,
      6'd8,
      6'd1,
      6'd0
    };
    return order[zigzag];
  endfunction

endpackage

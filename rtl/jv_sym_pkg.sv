package jv_sym_pkg;

  import jv_pkg::*;

  localparam int unsigned BLOCK_COEFS = 64;
  localparam int unsigned POS_W = 6;
  localparam int unsigned SIZE_W = 4;
  localparam int unsigned DIFF_W = COEF_W + 1;
  localparam int unsigned VALUE_W = COEF_W - 1;
  localparam int unsigned NUM_COMPONENTS = 3;
  localparam int unsigned COMP_W = 2;
  localparam int unsigned LAST_POS = BLOCK_COEFS - 1;
  localparam int unsigned ZRL_RUN = 16;
  localparam int unsigned MCU_BITS_W = 16;
  localparam logic [SYM_W-1:0] SYM_EOB = 8'h00;
  localparam logic [SYM_W-1:0] SYM_ZRL = 8'hF0;

  // natural index (8v + u) of each zigzag position
  localparam int unsigned ZIGZAG[BLOCK_COEFS] = '{
      0,
      1,
      8,
      16,
      9,
      2,
      3,
      10,
      17,
      24,
      32,
      25,
      18,
      11,
      4,
      5,
      12,
      19,
      26,
      33,
      40,
      48,
      41,
      34,
      27,
      20,
      13,
      6,
      7,
      14,
      21,
      28,
      35,
      42,
      49,
      56,
      57,
      50,
      43,
      36,
      29,
      22,
      15,
      23,
      30,
      37,
      44,
      51,
      58,
      59,
      52,
      45,
      38,
      31,
      39,
      46,
      53,
      60,
      61,
      54,
      47,
      55,
      62,
      63
  };

  typedef enum logic [COMP_W-1:0] {
    COMP_Y  = 2'd0,
    COMP_CB = 2'd1,
    COMP_CR = 2'd2
  } jv_comp_e;

  // side information of a link MB, taken at its start
  localparam int unsigned SIDE_IDX_W = 3;

  typedef struct packed {
    jv_mb_type_e                      mb_type;
    logic [SIZE_W-1:0]                mvd_x_size;
    logic [MVD_W-1:0]                 mvd_x_bits;
    logic [SIZE_W-1:0]                mvd_y_size;
    logic [MVD_W-1:0]                 mvd_y_bits;
    jv_intra_mode_e [LUMA_BLOCKS-1:0] modes;
  } jv_side_t;

  // one block handed from the slot reader to the scanner
  typedef struct packed {
    logic                  frame_abort;
    logic                  drop;
    logic [MCU_W-1:0]      mcu_y;
    logic                  dflt_set;
    logic                  chroma;
    logic                  dc_only;
    logic                  last_block;
    logic                  last_in_row;
    logic                  last_in_slice;
    logic                  last_in_frame;
    logic                  side_first;
    logic                  side_only;
    logic [SIDE_IDX_W-1:0] side_last;
    jv_side_t              side;
  } jv_block_meta_t;

  // category of a value, the bit length of its magnitude
  function automatic logic [SIZE_W-1:0] value_size(logic signed [DIFF_W-1:0] value);
    logic [DIFF_W-1:0] magnitude;
    logic [SIZE_W-1:0] size;
    magnitude = value < 0 ? DIFF_W'(-value) : DIFF_W'(value);
    size = '0;
    for (int i = 0; i < DIFF_W; i++) begin
      if (magnitude[i]) begin
        size = SIZE_W'(i + 1);
      end
    end
    return size;
  endfunction

  // appended bits, the value itself or its ones' complement in size bits
  function automatic logic [VALUE_W-1:0] value_bits(logic signed [DIFF_W-1:0] value,
                                                    logic [SIZE_W-1:0] size);
    logic [DIFF_W-1:0] raw;
    logic [DIFF_W-1:0] mask;
    raw  = value < 0 ? DIFF_W'(value - 1) : DIFF_W'(value);
    mask = ~(DIFF_W'('1) << size);
    return VALUE_W'(raw & mask);
  endfunction

  // position of the lowest set bit, as a balanced tree
  function automatic logic [POS_W-1:0] lowest_one(logic [BLOCK_COEFS-1:0] mask);
    logic [BLOCK_COEFS-1:0] any;
    logic [BLOCK_COEFS-1:0][POS_W-1:0] index;
    for (int i = 0; i < BLOCK_COEFS; i++) begin
      any[i]   = mask[i];
      index[i] = POS_W'(i);
    end
    for (int level = 0; level < POS_W; level++) begin
      for (int i = 0; i < (BLOCK_COEFS >> (level + 1)); i++) begin
        index[i] = any[2*i] ? index[2*i] : index[2*i+1];
        any[i]   = any[2*i] || any[2*i+1];
      end
    end
    return index[0];
  endfunction

  // side symbol at a position of the MB's side information
  function automatic jv_sym_t side_symbol(jv_side_t side, logic [SIDE_IDX_W-1:0] index);
    jv_sym_t symbol;
    symbol = '0;
    symbol.kind = SK_CODE;
    symbol.table_id = TBL_SIDE;
    if (index == '0) begin
      symbol.symbol = SIDE_TYPE_BASE + SYM_W'(side.mb_type);
    end else if (side.mb_type == MB_INTER) begin
      if (index == SIDE_IDX_W'(1)) begin
        symbol.symbol = SIDE_MVD_BASE + SYM_W'(side.mvd_x_size);
        symbol.extra = EXTRA_W'(side.mvd_x_bits);
        symbol.extra_len = CLEN_W'(side.mvd_x_size);
      end else begin
        symbol.symbol = SIDE_MVD_BASE + SYM_W'(side.mvd_y_size);
        symbol.extra = EXTRA_W'(side.mvd_y_bits);
        symbol.extra_len = CLEN_W'(side.mvd_y_size);
      end
    end else begin
      symbol.symbol = SIDE_MODE_BASE + SYM_W'(side.modes[2'(index-1'b1)]);
    end
    return symbol;
  endfunction

  // component of a block in coding order
  function automatic jv_comp_e block_comp(jv_chroma_e chroma, logic [BLK_W-1:0] block);
    jv_comp_e component;
    if (!block_is_chroma(chroma, block)) begin
      component = COMP_Y;
    end else begin
      component = block == blocks_per_mcu(chroma) - 1'b1 ? COMP_CR : COMP_CB;
    end
    return component;
  endfunction

endpackage

`include "jv_assert.svh"

module jv_pack_crc
  import jv_pkg::*;
#(
    localparam int unsigned CRC_W   = 32,
    localparam int unsigned COUNT_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // up to eight bytes per cycle, the first in lane 0
    input logic                    valid_i,
    input logic                    init_i,
    input logic [  BS_KW-1:0][7:0] data_i,
    input logic [COUNT_W-1:0]      count_i,

    output logic             busy_o,
    output logic [CRC_W-1:0] crc_o
);

  localparam int unsigned DATA_W = 8 * BS_KW;
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;

  typedef logic [CRC_W-1:0][DATA_W-1:0] data_rows_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_rows_t;

  // reflected crc of one byte, used only to build the constant matrices below
  function automatic logic [CRC_W-1:0] byte_step(logic [CRC_W-1:0] state, logic [7:0] data);
    logic [CRC_W-1:0] next;
    next = state ^ CRC_W'(data);
    for (int i = 0; i < 8; i++) begin
      next = next[0] ? (next >> 1) ^ POLY : next >> 1;
    end
    return next;
  endfunction

  // effect of each data bit on the state, from a zero state over eight bytes
  function automatic data_rows_t data_rows();
    data_rows_t rows;
    logic [CRC_W-1:0] column;
    logic [DATA_W-1:0] unit;
    rows = '0;
    for (int k = 0; k < DATA_W; k++) begin
      unit   = DATA_W'(1) << k;
      column = '0;
      for (int i = 0; i < BS_KW; i++) begin
        column = byte_step(column, unit[8*i+:8]);
      end
      for (int j = 0; j < CRC_W; j++) begin
        rows[j][k] = column[j];
      end
    end
    return rows;
  endfunction

  // effect of each state bit on the state after a number of zero bytes
  function automatic state_rows_t state_rows(int count);
    state_rows_t rows;
    logic [CRC_W-1:0] column;
    rows = '0;
    for (int k = 0; k < CRC_W; k++) begin
      column = CRC_W'(1) << k;
      for (int i = 0; i < count; i++) begin
        column = byte_step(column, 8'h00);
      end
      for (int j = 0; j < CRC_W; j++) begin
        rows[j][k] = column[j];
      end
    end
    return rows;
  endfunction

  localparam data_rows_t DATA_ROWS = data_rows();

  // data term, the bytes moved to the top lanes, because leading zero bytes leave a zero state
  logic [DATA_W-1:0] aligned;
  logic [ CRC_W-1:0] data_term;

  assign aligned = data_i << {COUNT_W'(BS_KW) - count_i, 3'b000};

  always_comb begin
    for (int j = 0; j < CRC_W; j++) begin
      data_term[j] = ^(aligned & DATA_ROWS[j]);
    end
  end

  logic valid_q;
  logic init_q;
  logic [COUNT_W-1:0] count_q;
  logic [CRC_W-1:0] term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      init_q  <= init_i;
      count_q <= count_i;
      term_q  <= data_term;
    end
  end

  // state term for every byte count, then the one taken
  logic [CRC_W-1:0] state_q;
  logic [CRC_W-1:0] base;
  logic [BS_KW:0][CRC_W-1:0] advanced;

  assign base = init_q ? '1 : state_q;

  for (genvar n = 0; n <= BS_KW; n++) begin : g_count
    localparam state_rows_t STATE_ROWS = state_rows(n);

    always_comb begin
      for (int j = 0; j < CRC_W; j++) begin
        advanced[n][j] = ^(base & STATE_ROWS[j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '1;
    end else if (valid_q) begin
      state_q <= advanced[count_q] ^ term_q;
    end
  end

  assign busy_o = valid_q;
  assign crc_o  = ~state_q;

  // checks
  `JV_ASSERT(count_a, !valid_i || count_i <= COUNT_W'(BS_KW))

endmodule

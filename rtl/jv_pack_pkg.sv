package jv_pack_pkg;

  import jv_pkg::*;

  localparam int unsigned GROUP_COUNT_W = 4;

  // byte source of a header step
  typedef enum logic [1:0] {
    HDR_CONST,
    HDR_QT,
    HDR_TABLE
  } jv_hdr_source_e;

  // up to one output word of bytes, lowest byte first
  typedef struct packed {
    logic [BS_KW-1:0][7:0]    data;
    logic [GROUP_COUNT_W-1:0] count;
    logic                     last;
    logic                     eoi;
    jv_tuser_t                tuser;
  } jv_group_t;

  function automatic jv_tuser_t packet_tuser(jv_pkt_kind_e kind, logic [FRAME_NUM_W-1:0] frame_num,
                                             logic [SLICE_W-1:0] slice);
    jv_tuser_t tuser;
    tuser = '0;
    tuser.kind = kind;
    tuser.frame_num = frame_num;
    tuser.slice = slice;
    return tuser;
  endfunction

endpackage

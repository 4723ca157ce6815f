package pnf_dmover_pkg;
  import pnf_pkg::*;

  localparam int unsigned BUF_W = CH_W + 1;
  localparam int unsigned SG_MAX = 32;
  localparam int unsigned SG_ENTRY_W = $clog2(SG_MAX);
  localparam int unsigned SG_BEATS = SG_MAX / 2;
  localparam int unsigned SG_BEAT_W = $clog2(SG_BEATS);
  localparam int unsigned PAGE_WORDS = PAGE_DATA_BYTES / WORD_BYTES;
  localparam int unsigned POS_W = $clog2(PAGE_WORDS + 1);
  localparam int unsigned BEATS_PER_4K = 4096 / WORD_BYTES;
  localparam int unsigned META_WORD = DATA_WORDS_PER_SLOT;
  localparam int unsigned SLOT_WRITES = DATA_WORDS_PER_SLOT + 1;

  typedef enum logic [1:0] {
    RD_LIST = 2'd0,
    RD_META = 2'd1,
    RD_DATA = 2'd2
  } pnf_dmover_rd_kind_e;

  // host read burst offered by a buffer
  typedef struct packed {
    logic [HADDR_W-1:0]   addr;
    logic [AXI_LEN_W-1:0] len;
    pnf_dmover_rd_kind_e  kind;
    logic [POS_W-1:0]     pos;
  } pnf_dmover_rd_offer_t;

  // host write burst offered by a buffer
  typedef struct packed {
    logic [HADDR_W-1:0]   addr;
    logic [AXI_LEN_W-1:0] len;
    logic                 meta;
    logic [POS_W-1:0]     pos;
  } pnf_dmover_wr_offer_t;

  // state of one outstanding host read burst
  typedef struct packed {
    logic [BUF_W-1:0]    buf_index;
    pnf_dmover_rd_kind_e kind;
    logic [POS_W-1:0]    pos;
  } pnf_dmover_rd_tag_t;

  // page buffer reads behind one host write burst
  typedef struct packed {
    logic [BUF_W-1:0]      buf_index;
    logic                  meta;
    logic [BUF_ADDR_W-1:0] start;
    logic [AXI_LEN_W-1:0]  len;
  } pnf_dmover_fetch_t;

  // checks of the two entries in one beat of a scatter-gather list
  typedef struct packed {
    logic [SG_BEAT_W-1:0] index;
    logic                 bad_lo;
    logic [POS_W-1:0]     words_lo;
    logic                 bad_hi;
    logic [POS_W-1:0]     words_hi;
  } pnf_dmover_list_beat_t;

  // host addresses in the stream build
  // The stream interface finds the command and the position of every burst in
  // its address: word in bits 13:5, tag in 21:14, metadata beat in bit 22 and
  // cid in 47:32.
  localparam int unsigned STREAM_WORD_LSB = 5;
  localparam int unsigned STREAM_WORD_W = 9;
  localparam int unsigned STREAM_TAG_LSB = 14;
  localparam int unsigned STREAM_META_BIT = 22;
  localparam int unsigned STREAM_CID_LSB = 32;

  // Each buffer keeps at most four host reads open in the stream build, so the
  // 32 read IDs never all wait on pages that come later on the write-data stream.
  localparam int unsigned STREAM_RD_LIMIT = 4;

  function automatic logic [HADDR_W-1:0] stream_addr(input logic [TAG_W-1:0] tag,
                                                     input logic [CID_W-1:0] cid, input logic meta);
    logic [HADDR_W-1:0] addr;
    addr = '0;
    addr[STREAM_TAG_LSB+:TAG_W] = tag;
    addr[STREAM_META_BIT] = meta;
    addr[STREAM_CID_LSB+:CID_W] = cid;
    return addr;
  endfunction

  function automatic logic [BUF_ADDR_W-1:0] pbuf_word(input logic [SLOT_W-1:0] slot,
                                                      input logic [BUF_ADDR_W-1:0] word);
    return ({6'd0, slot} << 5) + ({6'd0, slot} << 2) + word;
  endfunction

  // completion info of a read: level in 3:0, largest LDPC iteration count of the last pass in 13:8,
  // soft flag in 16

  function automatic logic [31:0] read_info(input logic [T_LEVEL_W-1:0] t_level,
                                            input logic [LDPC_ITER_W-1:0] iterations,
                                            input logic soft_done);
    logic [31:0] info;
    info = '0;
    info[T_LEVEL_W-1:0] = t_level;
    info[8+:LDPC_ITER_W] = iterations;
    info[INFO_SOFT_BIT] = soft_done;
    return info;
  endfunction

endpackage

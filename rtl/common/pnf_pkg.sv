package pnf_pkg;

  // build geometry
  localparam int unsigned RING_NUM_CH = 8;
  localparam int unsigned RING_NUM_CE = 8;
  localparam int unsigned RING_NUM_DEC = 4;
  localparam int unsigned STREAM_NUM_CH = 4;
  localparam int unsigned STREAM_NUM_CE = 4;
  localparam int unsigned STREAM_NUM_DEC = 2;
  localparam int unsigned NUM_ENC = 2;

  localparam int unsigned MAX_CH = 8;
  localparam int unsigned MAX_CE = 8;
  localparam int unsigned LUNS_PER_CE = 2;
  localparam int unsigned LUNS_PER_CH = MAX_CE * LUNS_PER_CE;
  localparam int unsigned MAX_LUNS = MAX_CH * LUNS_PER_CH;
  localparam int unsigned CH_W = 3;
  localparam int unsigned CE_W = 3;
  localparam int unsigned CLUN_W = 4;
  localparam int unsigned GLUN_W = 7;

  localparam int unsigned NUM_TAGS = 256;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned CID_W = 16;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned PAGE_W = 16;
  localparam int unsigned ROW_W = 24;
  localparam int unsigned COL_W = 16;

  // page and slot layout
  localparam int unsigned SLOTS_PER_PAGE = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned SLOT_BYTES = 1152;
  localparam int unsigned SLOT_DATA_BYTES = 1024;
  localparam int unsigned SLOT_META_BYTES = 2;
  localparam int unsigned PAGE_ARRAY_BYTES = SLOTS_PER_PAGE * SLOT_BYTES;
  localparam int unsigned PAGE_DATA_BYTES = SLOTS_PER_PAGE * SLOT_DATA_BYTES;
  localparam int unsigned WORD_BITS = 256;
  localparam int unsigned WORD_BYTES = WORD_BITS / 8;
  localparam int unsigned WORDS_PER_SLOT = SLOT_BYTES / WORD_BYTES;
  localparam int unsigned DATA_WORDS_PER_SLOT = SLOT_DATA_BYTES / WORD_BYTES;
  localparam int unsigned BUF_WORDS = SLOTS_PER_PAGE * WORDS_PER_SLOT;
  localparam int unsigned BUF_ADDR_W = 10;
  localparam int unsigned BUFS_PER_CH = 2;
  localparam int unsigned DQ_W = 32;
  localparam int unsigned BEATS_PER_WORD = WORD_BITS / DQ_W;
  localparam int unsigned BEATS_PER_SLOT = SLOT_BYTES / (DQ_W / 8);
  localparam int unsigned BEATS_PER_PAGE = PAGE_ARRAY_BYTES / (DQ_W / 8);

  // error correction
  localparam int unsigned GF_M = 14;
  localparam int unsigned T_MAX = 72;
  localparam int unsigned T_STEP = 8;
  localparam int unsigned T_LEVEL_W = 4;
  localparam int unsigned T_LEVEL_MAX = T_MAX / T_STEP;
  localparam int unsigned MSG_BITS = (SLOT_DATA_BYTES + SLOT_META_BYTES) * 8;
  localparam int unsigned PARITY_BITS_MAX = GF_M * T_MAX;
  localparam int unsigned NERR_W = 7;

  // ldpc code, selected by t_level ECC_LDPC
  localparam logic [T_LEVEL_W-1:0] ECC_LDPC = 4'd10;
  localparam int unsigned LDPC_Z = 144;
  localparam int unsigned LDPC_ROWS = 7;
  localparam int unsigned LDPC_COLS = 64;
  localparam int unsigned LDPC_MSG_COLS = 57;
  localparam int unsigned LDPC_N = LDPC_Z * LDPC_COLS;
  localparam int unsigned LDPC_SHIFT_W = 8;
  localparam int unsigned LDPC_MAX_ROW_DEG = 28;
  localparam int unsigned LDPC_LLR_W = 4;
  localparam int unsigned LDPC_MAG_W = 3;
  localparam int unsigned LDPC_POST_W = 7;
  localparam int unsigned LDPC_CHK_W = 5;
  localparam int unsigned LDPC_ITER_W = 6;
  localparam int unsigned LDPC_CORR_W = 14;
  localparam int unsigned LDPC_LOAD_BITS = 64;
  // soft-decision recovery
  localparam int unsigned SOFT_LEN_W = 3;
  localparam int unsigned SOFT_LEN_MAX = 6;
  localparam int unsigned SOFT_ENTRIES = 8;
  localparam int unsigned SOFT_ENTRY_W = 3;
  localparam int unsigned SOFT_COUNT_W = 3;
  localparam int unsigned SOFT_NUM_MAG = SOFT_LEN_MAX + 1;
  localparam int unsigned SOFT_CHUNK_BITS = 64;
  localparam int unsigned SOFT_WORDS_PER_SLOT = LDPC_N / SOFT_CHUNK_BITS;
  localparam int unsigned SOFT_ADDR_W = 12;
  localparam int unsigned INFO_SOFT_BIT = 16;

  // host memory
  localparam int unsigned HADDR_W = 64;
  localparam int unsigned HMEM_ID_W = 5;
  localparam int unsigned HMEM_MAX_OUTSTANDING = 32;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;

  // configuration
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned SEQ_DEPTH = 128;
  localparam int unsigned SEQ_PC_W = 7;
  localparam int unsigned NUM_ENTRIES = 16;
  localparam int unsigned RETRY_STEPS = 16;
  localparam int unsigned RETRY_STEP_W = 4;
  localparam int unsigned NUM_PHASES = 4;
  localparam int unsigned NUM_CYC_TYPES = 5;
  localparam int unsigned NUM_TO_CLASSES = 8;
  localparam int unsigned TIMEOUT_W = 24;

  // descriptor opcodes
  typedef enum logic [7:0] {
    OPC_READ        = 8'h01,
    OPC_PROGRAM     = 8'h02,
    OPC_ERASE       = 8'h03,
    OPC_READ_ID     = 8'h04,
    OPC_READ_STATUS = 8'h05,
    OPC_RESET_LUN   = 8'h06,
    OPC_SET_FEATURE = 8'h07
  } pnf_opcode_e;

  // descriptor flag bits (descriptor dword 0, bits 15:8)
  localparam int unsigned FLAG_SG = 0;
  localparam int unsigned FLAG_SCRAMBLE = 1;
  localparam int unsigned FLAG_MULTI_PLANE = 2;

  typedef enum logic [2:0] {
    CLS_READ    = 3'd0,
    CLS_PROGRAM = 3'd1,
    CLS_ERASE   = 3'd2,
    CLS_READ_ID = 3'd3,
    CLS_STATUS  = 3'd4,
    CLS_RESET   = 3'd5,
    CLS_FEATURE = 3'd6
  } pnf_opclass_e;

  typedef enum logic [3:0] {
    ST_SUCCESS          = 4'd0,
    ST_PROGRAM_FAIL     = 4'd1,
    ST_ERASE_FAIL       = 4'd2,
    ST_TIMEOUT          = 4'd3,
    ST_UNCORRECTABLE    = 4'd4,
    ST_WRITE_PROTECTED  = 4'd5,
    ST_INVALID          = 4'd6,
    ST_ABORTED          = 4'd7,
    ST_OFFLINE          = 4'd8,
    ST_LUN_FAILED       = 4'd9,
    ST_ABORTED_BY_RESET = 4'd10,
    ST_HOST_ERROR       = 4'd11,
    ST_DATA_REQUEST     = 4'd12
  } pnf_status_e;

  // 64-byte submission descriptor, dword 0 in the least significant bits
  typedef struct packed {
    logic [31:0] dw15;
    logic [31:0] dw14;
    logic [31:0] dw13;
    logic [31:0] dw12;
    logic [31:0] feat_param;
    logic [23:0] rsvd10;
    logic [7:0]  feat_addr;
    logic [63:0] meta_ptr;
    logic [31:0] rsvd7;
    logic [23:0] rsvd6;
    logic [7:0]  sg_count;
    logic [63:0] data_ptr;
    logic [15:0] block;
    logic [15:0] page;
    logic [24:0] rsvd2;
    logic        lun;
    logic [2:0]  ce;
    logic [2:0]  ch;
    logic [15:0] rsvd1;
    logic [15:0] cid;
    logic [11:0] rsvd0;
    logic [3:0]  t_level;
    logic [7:0]  flags;
    logic [7:0]  opcode;
  } pnf_desc_t;

  // 16-byte completion entry, dword 0 in the least significant bits
  typedef struct packed {
    logic [15:0] rsvd3;
    logic [15:0] sq_head;
    logic [31:0] info;
    logic [15:0] fail_map;
    logic [7:0]  max_corrected;
    logic [7:0]  retry_steps;
    logic        phase;
    logic [2:0]  rsvd0;
    logic [3:0]  status;
    logic [7:0]  tag;
    logic [15:0] cid;
  } pnf_cqe_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [CE_W-1:0] ce;
    logic            lun;
  } pnf_lun_addr_t;

  // front end to scheduler
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    pnf_opclass_e         opclass;
    pnf_lun_addr_t        lun;
    logic [BLOCK_W-1:0]   block;
    logic [PAGE_W-1:0]    page;
    logic [T_LEVEL_W-1:0] t_level;
    logic                 scramble;
    logic                 multi_plane;
    logic [7:0]           feat_addr;
    logic [31:0]          feat_param;
  } pnf_sched_entry_t;

  // sequence table entry points
  typedef enum logic [3:0] {
    EP_READ         = 4'd0,
    EP_PROGRAM      = 4'd1,
    EP_ERASE        = 4'd2,
    EP_READ_ID      = 4'd3,
    EP_READ_STATUS  = 4'd4,
    EP_RESET        = 4'd5,
    EP_SUSPEND      = 4'd6,
    EP_RESUME       = 4'd7,
    EP_RETRY_READ   = 4'd8,
    EP_MP_FIRST     = 4'd9,
    EP_MP_SECOND    = 4'd10,
    EP_FEATURE      = 4'd11,
    EP_RESEL_DOUT   = 4'd12,
    EP_RESEL_DIN    = 4'd13,
    EP_RETRY_RESTORE = 4'd14,
    EP_LUN_RESET    = 4'd15
  } pnf_entry_e;

  typedef struct packed {
    logic                valid;
    logic                target_scope;
    logic [SEQ_PC_W-1:0] pc;
  } pnf_entry_t;

  typedef pnf_entry_t [NUM_ENTRIES-1:0] pnf_entry_table_t;

  // microinstruction, bits 31:28
  typedef enum logic [3:0] {
    MI_END           = 4'd0,
    MI_CMD           = 4'd1,
    MI_ADDR          = 4'd2,
    MI_DIN           = 4'd3,
    MI_DOUT          = 4'd4,
    MI_WAIT_READY    = 4'd5,
    MI_STATUS_POLL   = 4'd6,
    MI_FEATURE_WRITE = 4'd7,
    MI_DELAY         = 4'd8
  } pnf_mi_op_e;

  typedef enum logic [1:0] {
    ADDR_FULL    = 2'd0,
    ADDR_ROW     = 2'd1,
    ADDR_LITERAL = 2'd2,
    ADDR_COLUMN  = 2'd3
  } pnf_addr_mode_e;

  typedef enum logic [1:0] {
    DOUT_PAGE   = 2'd0,
    DOUT_FAILED = 2'd1,
    DOUT_RESULT = 2'd2
  } pnf_dout_dest_e;

  typedef enum logic [1:0] {
    FPARAM_OPERAND     = 2'd0,
    FPARAM_RETRY_STEP  = 2'd1,
    FPARAM_RETRY_FIRST = 2'd2,
    FPARAM_ZERO        = 2'd3
  } pnf_fparam_src_e;

  typedef enum logic [2:0] {
    TO_READ    = 3'd0,
    TO_PROGRAM = 3'd1,
    TO_ERASE   = 3'd2,
    TO_RESET   = 3'd3,
    TO_FEATURE = 3'd4,
    TO_SUSPEND = 3'd5,
    TO_RESUME  = 3'd6,
    TO_STATUS  = 3'd7
  } pnf_to_class_e;

  typedef struct packed {
    pnf_mi_op_e  op;
    logic [27:0] arg;
  } pnf_mi_t;

  // timing profile
  localparam int unsigned VEC_CE = 0;
  localparam int unsigned VEC_CLE = 1;
  localparam int unsigned VEC_ALE = 2;
  localparam int unsigned VEC_WE_N = 3;
  localparam int unsigned VEC_RE_N = 4;
  localparam int unsigned VEC_DQ_OE = 5;
  localparam int unsigned VEC_W = 6;

  typedef enum logic [2:0] {
    CYC_CMD  = 3'd0,
    CYC_ADDR = 3'd1,
    CYC_DIN  = 3'd2,
    CYC_DOUT = 3'd3,
    CYC_STAT = 3'd4,
    CYC_IDLE = 3'd5
  } pnf_cyc_type_e;

  typedef struct packed {
    logic [VEC_W-1:0] vec;
    logic [7:0]       count;
  } pnf_phase_t;

  typedef pnf_phase_t [NUM_PHASES-1:0] pnf_cyc_timing_t;

  typedef struct packed {
    pnf_cyc_timing_t [NUM_CYC_TYPES-1:0]     cyc;
    logic [15:0]                             t_wb;
    logic [15:0]                             t_whr;
    logic [15:0]                             t_adl;
    logic [15:0]                             t_ccs;
    logic [15:0]                             t_rr;
    logic [15:0]                             poll_interval;
    logic [NUM_TO_CLASSES-1:0][TIMEOUT_W-1:0] timeout;
    logic [2:0]                              susp_bit;
    logic [3:0]                              page_bits;
    logic [4:0]                              block_bits;
  } pnf_profile_t;

  // scheduler to sequencer
  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    pnf_entry_e                entry;
    logic [CLUN_W-1:0]         lun;
    logic [BLOCK_W-1:0]        block;
    logic [PAGE_W-1:0]         page;
    logic [EPOCH_W-1:0]        epoch;
    logic                      buf_id;
    logic                      pair_valid;
    logic [TAG_W-1:0]          pair_tag;
    logic [BLOCK_W-1:0]        pair_block;
    logic                      pair_buf_id;
    logic                      scramble;
    logic [7:0]                feat_addr;
    logic [31:0]               feat_param;
    logic [RETRY_STEP_W-1:0]   retry_step;
    logic [SLOTS_PER_PAGE-1:0] slot_mask;
    logic                      soft_step;
    logic                      withdraw;
    logic                      withdraw_timeout;
  } pnf_seq_op_t;

  typedef enum logic [2:0] {
    EVT_DONE      = 3'd0,
    EVT_DOUT_DONE = 3'd1,
    EVT_SUSPENDED = 3'd2,
    EVT_NOT_SUSPENDED = 3'd3,
    EVT_RESUMED   = 3'd4,
    EVT_TIMEOUT   = 3'd5,
    EVT_RESET_ABORT = 3'd6
  } pnf_seq_evt_e;

  // sequencer to scheduler and completion unit
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [CLUN_W-1:0] lun;
    pnf_entry_e        entry;
    pnf_seq_evt_e      kind;
    pnf_status_e       status;
    logic [7:0]        nand_status;
    logic [31:0]       result;
  } pnf_seq_evt_t;

  typedef enum logic {
    DM_SLOT_LANDED = 1'b0,
    DM_DOUT_ABORT  = 1'b1
  } pnf_dm_evt_e;

  // sequencer to data mover
  typedef struct packed {
    pnf_dm_evt_e       kind;
    pnf_status_e       status;
    logic [TAG_W-1:0]  tag;
    logic              buf_id;
    logic [SLOT_W-1:0] slot;
    logic              soft_step;
    logic              strobe0;
  } pnf_seq_dm_evt_t;

  // sequencer to timing and PHY interface
  typedef struct packed {
    pnf_cyc_type_e      ctype;
    logic [CE_W-1:0]    ce;
    logic [EPOCH_W-1:0] epoch;
    logic [15:0]        idle_count;
    logic [DQ_W-1:0]    data;
  } pnf_bus_cyc_t;

  // page buffer word port
  typedef struct packed {
    logic                  we;
    logic                  buf_id;
    logic [BUF_ADDR_W-1:0] addr;
    logic [WORD_BITS-1:0]  wdata;
  } pnf_pbuf_req_t;

  localparam int unsigned PBUF_RD_LATENCY = 2;

  // scheduler and data mover buffer handshakes
  typedef struct packed {
    logic [CH_W-1:0]      ch;
    logic                 buf_id;
    logic [TAG_W-1:0]     tag;
    logic                 is_program;
    logic [T_LEVEL_W-1:0] t_level;
    logic [CLUN_W-1:0]    lun;
    logic [EPOCH_W-1:0]   epoch;
  } pnf_buf_assign_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic            buf_id;
    logic            host_error;
  } pnf_buf_event_t;

  // encoder and decoder jobs
  typedef struct packed {
    logic [CH_W-1:0]      ch;
    logic                 buf_id;
    logic [SLOT_W-1:0]    slot;
    logic [T_LEVEL_W-1:0] t_level;
  } pnf_ecc_job_t;

  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic              buf_id;
    logic [SLOT_W-1:0] slot;
    logic              fail;
    logic [NERR_W-1:0] corrected;
  } pnf_dec_result_t;

  // ldpc decoder jobs, results and banked settings
  typedef enum logic [1:0] {
    LDPC_FIRST   = 2'd0,
    LDPC_RETRY   = 2'd1,
    LDPC_COMBINE = 2'd2,
    LDPC_SOFT    = 2'd3
  } pnf_ldpc_kind_e;

  typedef logic [SOFT_NUM_MAG-1:0][LDPC_MAG_W-1:0] pnf_soft_mag_t;
  typedef struct packed {
    logic [SOFT_LEN_W-1:0]  soft_len;
    pnf_soft_mag_t          soft_mag;
    logic [LDPC_MAG_W-1:0]  hard_mag;
    logic [LDPC_ITER_W-1:0] hard_iter_limit;
    logic [LDPC_ITER_W-1:0] soft_iter_limit;
  } pnf_ldpc_cfg_t;

  typedef struct packed {
    logic [CH_W-1:0]        ch;
    logic                   buf_id;
    logic [SLOT_W-1:0]      slot;
    pnf_ldpc_kind_e         kind;
    logic [LDPC_MAG_W-1:0]  hard_mag;
    logic [LDPC_ITER_W-1:0] iter_limit;
    logic                   strobe0;
    pnf_soft_mag_t          soft_mag;
  } pnf_ldpc_job_t;

  typedef struct packed {
    logic [CH_W-1:0]        ch;
    logic                   buf_id;
    logic [SLOT_W-1:0]      slot;
    pnf_ldpc_kind_e         kind;
    logic                   fail;
    logic [LDPC_ITER_W-1:0] iterations;
    logic [LDPC_CORR_W-1:0] corrected;
  } pnf_ldpc_result_t;

  // data mover to read-recovery manager and back
  typedef struct packed {
    logic [CH_W-1:0]           ch;
    logic                      buf_id;
    logic [TAG_W-1:0]          tag;
    logic [CLUN_W-1:0]         lun;
    logic [EPOCH_W-1:0]        epoch;
    logic [RETRY_STEP_W-1:0]   retry_step;
    logic [SLOTS_PER_PAGE-1:0] fail_map;
    logic [NERR_W-1:0]         max_corrected;
    logic                      ldpc;
  } pnf_page_result_t;

  typedef struct packed {
    logic [CH_W-1:0]           ch;
    logic                      buf_id;
    logic [TAG_W-1:0]          tag;
    logic [RETRY_STEP_W:0]     retry_steps;
    logic [SLOTS_PER_PAGE-1:0] fail_map;
    logic                      soft_done;
  } pnf_read_final_t;

  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    logic [CH_W-1:0]           ch;
    logic [CLUN_W-1:0]         lun;
    logic [RETRY_STEP_W-1:0]   retry_step;
    logic [SLOTS_PER_PAGE-1:0] slot_mask;
    logic                      restore;
    logic                      soft_step;
  } pnf_retry_req_t;
  // soft decode of a recovery's failed slots, from the recovery manager to the soft store
  typedef struct packed {
    logic [CH_W-1:0]           ch;
    logic                      buf_id;
    logic [SLOTS_PER_PAGE-1:0] slot_mask;
    pnf_soft_mag_t             soft_mag;
    logic [LDPC_ITER_W-1:0]    iter_limit;
  } pnf_soft_dec_cmd_t;

  // done records into the completion unit
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    pnf_status_e          status;
    logic                 lun_valid;
    logic [GLUN_W-1:0]    glun;
    logic [7:0]           retry_steps;
    logic [7:0]           max_corrected;
    logic [15:0]          fail_map;
    logic [31:0]          info;
  } pnf_done_t;

  // completion unit to front end
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [3:0]       status;
    logic [7:0]       retry_steps;
    logic [7:0]       max_corrected;
    logic [15:0]      fail_map;
    logic [31:0]      info;
  } pnf_cmpl_rec_t;

  // host memory client port (internal form of the AXI4 master)
  typedef struct packed {
    logic [HADDR_W-1:0]   addr;
    logic [AXI_LEN_W-1:0] len;
    logic [HMEM_ID_W-1:0] id;
  } pnf_hmem_req_t;

  typedef struct packed {
    logic [WORD_BITS-1:0] data;
    logic                 last;
    logic [1:0]           resp;
    logic [HMEM_ID_W-1:0] id;
  } pnf_hmem_rdata_t;

  typedef struct packed {
    logic [WORD_BITS-1:0]   data;
    logic [WORD_BYTES-1:0]  strb;
    logic                   last;
  } pnf_hmem_wdata_t;

  typedef struct packed {
    logic [1:0]           resp;
    logic [HMEM_ID_W-1:0] id;
  } pnf_hmem_wresp_t;

  // ring registers to the ring interface
  typedef struct packed {
    logic [HADDR_W-1:0] sq_base;
    logic [15:0]        sq_size;
    logic [HADDR_W-1:0] cq_base;
    logic [15:0]        cq_size;
  } pnf_ring_cfg_t;

  // per-LUN limits
  typedef struct packed {
    logic [2:0] suspend_limit;
    logic [2:0] reads_per_suspend;
    logic [3:0] bypass_limit;
  } pnf_lun_limits_t;

  typedef struct packed {
    logic        enable;
    logic [7:0]  count_threshold;
    logic [15:0] timer;
  } pnf_irq_cfg_t;

  // helpers
  function automatic logic [GLUN_W-1:0] glun_of(pnf_lun_addr_t a);
    return {a.ch, a.ce, a.lun};
  endfunction

  function automatic logic [ROW_W-1:0] row_address(
    input logic lun, input logic [BLOCK_W-1:0] block, input logic [PAGE_W-1:0] page,
    input logic [3:0] page_bits, input logic [4:0] block_bits);
    logic [ROW_W-1:0] page_part;
    logic [ROW_W-1:0] block_part;
    logic [ROW_W-1:0] lun_part;
    page_part = ROW_W'(page) & ((ROW_W'(1) << page_bits) - ROW_W'(1));
    block_part = (ROW_W'(block) & ((ROW_W'(1) << block_bits) - ROW_W'(1))) << page_bits;
    lun_part = ROW_W'(lun) << (5'(page_bits) + block_bits);
    return page_part | block_part | lun_part;
  endfunction

endpackage

package pnf_seq_pkg;

  import pnf_pkg::*;

  // context geometry
  localparam int unsigned CTX_PER_LUN = 2;
  localparam int unsigned CTX_W = CLUN_W + 1;
  localparam int unsigned WORD_IDX_W = 6;
  localparam int unsigned BEAT_IDX_W = 3;

  // bus sharing
  localparam int unsigned CHUNK_CLOCKS = 256;
  localparam int unsigned ELAPSED_W = 10;
  localparam int unsigned STARVE_LIMIT = 4;
  localparam logic [15:0] SUSPEND_POLL_MAX = 16'd32;
  localparam int unsigned RB_SETTLE = 3;

  // queues
  localparam int unsigned DM_FIFO_DEPTH = 4;
  localparam int unsigned DIN_FIFO_DEPTH = 4;
  localparam int unsigned CYC_FIFO_DEPTH = 2;

  // nand command bytes the sequencer issues by itself
  localparam logic [7:0] NAND_STATUS = 8'h70;
  localparam logic [7:0] NAND_LUN_STATUS = 8'h78;

  // status register bits
  localparam int unsigned SR_FAIL = 0;
  localparam int unsigned SR_RDY = 6;
  localparam int unsigned SR_WP_N = 7;

  // scrambler
  localparam logic [31:0] SCRAM_MASK = 32'hE000_0200;
  localparam logic [23:0] SCRAM_ROW_MIX = 24'h9E_3779;

  typedef enum logic [3:0] {
    CTX_FREE      = 4'd0,
    CTX_RUN       = 4'd1,
    CTX_EXEC      = 4'd2,
    CTX_WAIT_RDY  = 4'd3,
    CTX_POLL_WAIT = 4'd4,
    CTX_DELAY     = 4'd5,
    CTX_HOLD      = 4'd6,
    CTX_PARKED    = 4'd7,
    CTX_DONE      = 4'd8,
    CTX_ARMED     = 4'd9
  } pnf_ctx_state_e;

  typedef enum logic [4:0] {
    X_IDLE,
    X_LOAD,
    X_FETCH,
    X_NEXT,
    X_DECODE,
    X_RETRY,
    X_CMD,
    X_ADDR,
    X_GAP,
    X_STAT,
    X_STAT_WAIT,
    X_RESULT,
    X_RESULT_WAIT,
    X_PARAM,
    X_DATA_START,
    X_DATA_SETUP,
    X_DATA,
    X_DATA_STOP,
    X_DATA_END,
    X_DRAIN,
    X_ABORT,
    X_RELEASE
  } pnf_exec_state_e;

  // resume point of a data transfer
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [WORD_IDX_W-1:0] word;
  } pnf_seq_pos_t;

  // op fields fixed for the life of a context
  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    pnf_entry_e                entry;
    logic [EPOCH_W-1:0]        epoch;
    logic [ROW_W-1:0]          row;
    logic                      buf_id;
    logic                      scramble;
    logic                      internal;
    logic [7:0]                feat_addr;
    logic [31:0]               feat_param;
    logic [RETRY_STEP_W-1:0]   retry_step;
    logic                      soft_step;
    logic                      withdraw;
    logic                      withdraw_timeout;
    logic [SLOTS_PER_PAGE-1:0] slot_mask;
    logic                      pair;
    logic [TAG_W-1:0]          pair_tag;
    logic [ROW_W-1:0]          pair_row;
    logic                      pair_buf_id;
  } pnf_seq_ctx_op_t;

  // fields the executor loads at grant and writes back at release
  typedef struct packed {
    logic [SEQ_PC_W-1:0] pc;
    pnf_seq_pos_t        pos;
    logic [31:0]         scram;
    logic                positioned;
    logic                plane;
    logic                plane_step;
    logic                long_req;
    logic                poll_loop;
    logic                status_valid;
    logic [7:0]          nand_status;
    logic                pair_status_valid;
    logic [7:0]          pair_nand_status;
    logic [31:0]         result;
  } pnf_seq_ctx_dyn_t;

  typedef struct packed {
    pnf_ctx_state_e       state;
    pnf_seq_ctx_dyn_t     dyn;
    logic                 timeout_load;
    logic [TIMEOUT_W-1:0] timeout_value;
    logic [15:0]          interval;
    pnf_seq_evt_e         evt_kind;
    pnf_status_e          evt_status;
  } pnf_seq_wb_t;

  // command, address and gap cycles of the running segment
  typedef struct packed {
    logic [7:0]      cmd;
    logic [39:0]     addr;
    logic [2:0]      addr_left;
    logic [15:0]     gap;
    logic [31:0]     param;
    pnf_exec_state_e after_cmd;
    pnf_exec_state_e after_addr;
    pnf_exec_state_e after_gap;
  } pnf_seq_seg_t;

  // context state written back when the executor lets go
  typedef struct packed {
    pnf_ctx_state_e       state;
    logic                 timeout_load;
    logic [TIMEOUT_W-1:0] timeout;
    logic [15:0]          interval;
    pnf_seq_evt_e         kind;
    pnf_status_e          status;
  } pnf_seq_rel_t;

  typedef struct packed {
    logic              found;
    logic [SLOT_W-1:0] slot;
  } pnf_slot_pick_t;

  // first slot of the mask at or after the given one
  function automatic pnf_slot_pick_t first_slot_from(input logic [SLOTS_PER_PAGE-1:0] mask,
                                                     input logic [SLOT_W-1:0] from);
    pnf_slot_pick_t pick;
    pick = '0;
    for (int i = SLOTS_PER_PAGE - 1; i >= 0; i--) begin
      if (mask[i] && (SLOT_W'(i) >= from)) begin
        pick.found = 1'b1;
        pick.slot = SLOT_W'(i);
      end
    end
    return pick;
  endfunction

  // first slot of the mask after the given one
  function automatic pnf_slot_pick_t next_slot_after(input logic [SLOTS_PER_PAGE-1:0] mask,
                                                     input logic [SLOT_W-1:0] after);
    pnf_slot_pick_t pick;
    pick = '0;
    for (int i = SLOTS_PER_PAGE - 1; i >= 0; i--) begin
      if (mask[i] && (SLOT_W'(i) > after)) begin
        pick.found = 1'b1;
        pick.slot = SLOT_W'(i);
      end
    end
    return pick;
  endfunction

  // byte column of a word boundary: 1152 * slot + 32 * word
  function automatic logic [COL_W-1:0] column_of(input pnf_seq_pos_t pos);
    return (COL_W'(pos.slot) << 10) + (COL_W'(pos.slot) << 7) + (COL_W'(pos.word) << 5);
  endfunction

  // page buffer word address: 36 * slot + word
  function automatic logic [BUF_ADDR_W-1:0] word_addr_of(input pnf_seq_pos_t pos);
    return (BUF_ADDR_W'(pos.slot) << 5) + (BUF_ADDR_W'(pos.slot) << 2) + BUF_ADDR_W'(pos.word);
  endfunction

  // clocks of one data cycle in a profile, at least one
  function automatic logic [9:0] beat_clocks(input pnf_cyc_timing_t timing);
    logic [9:0] sum;
    logic       ended;
    sum = '0;
    ended = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (timing[p].count == 8'd0) begin
        ended = 1'b1;
      end
      if (!ended) begin
        sum = sum + 10'(timing[p].count);
      end
    end
    return (sum == 10'd0) ? 10'd1 : sum;
  endfunction

  function automatic logic [31:0] scram_seed(input logic [ROW_W-1:0] row,
                                             input logic [SLOT_W-1:0] slot);
    return {row ^ SCRAM_ROW_MIX, slot, 4'b0001};
  endfunction

  // 32 steps of the galois register
  function automatic logic [31:0] scram_advance(input logic [31:0] state);
    logic [31:0] s;
    s = state;
    for (int i = 0; i < 32; i++) begin
      s = s[0] ? ((s >> 1) ^ SCRAM_MASK) : (s >> 1);
    end
    return s;
  endfunction

endpackage

package pnf_sched_pkg;

  import pnf_pkg::*;

  // class groups with their own eligible counters
  typedef enum logic [1:0] {
    GRP_READ    = 2'd0,
    GRP_PROGRAM = 2'd1,
    GRP_OTHER   = 2'd2,
    GRP_RESET   = 2'd3
  } pnf_sched_group_e;

  typedef enum logic [1:0] {
    PH_QUEUED  = 2'd0,
    PH_STAGING = 2'd1,
    PH_STAGED  = 2'd2,
    PH_RUNNING = 2'd3
  } pnf_sched_phase_e;

  // what a pick does with the entry it finds
  typedef enum logic [2:0] {
    ACT_READ    = 3'd0,
    ACT_STAGE   = 3'd1,
    ACT_OTHER   = 3'd2,
    ACT_RESET   = 3'd3,
    ACT_FAIL    = 3'd4,
    ACT_SUSPEND = 3'd5
  } pnf_sched_action_e;

  // erase or program moved aside by a suspension
  typedef enum logic [2:0] {
    PARK_SUSPENDING = 3'd0,
    PARK_PARKED     = 3'd1,
    PARK_RESUMING   = 3'd2,
    PARK_RUNNING    = 3'd3,
    PARK_FINISHING  = 3'd4
  } pnf_sched_park_e;

  // ops that a channel loads without the pick pipeline
  typedef enum logic [1:0] {
    DIR_RESET   = 2'd0,
    DIR_RESTORE = 2'd1,
    DIR_RESUME  = 2'd2,
    DIR_RETRY   = 2'd3
  } pnf_sched_direct_e;

  localparam int unsigned COUNT_W = TAG_W + 1;
  localparam int unsigned BANK_COUNT_W = TAG_W + 2;

  typedef struct packed {
    logic [PAGE_W-1:0]    page;
    logic [T_LEVEL_W-1:0] t_level;
    logic                 scramble;
    logic [7:0]           feat_addr;
    logic [31:0]          feat_param;
  } pnf_sched_payload_t;

  // fields of a pair partner held beside the payload memory
  typedef struct packed {
    logic [PAGE_W-1:0]    page;
    logic [T_LEVEL_W-1:0] t_level;
    logic                 scramble;
  } pnf_sched_partner_t;

  typedef struct packed {
    logic                      own_valid;
    logic [TAG_W-1:0]          own_tag;
    logic                      own_pair_valid;
    logic [TAG_W-1:0]          own_pair_tag;
    logic                      own_pair_buf;
    logic [BLOCK_W-1:0]        own_pair_block;
    logic                      pair_running;
    logic                      pair_final_early;
    logic                      pair_retry_pending;
    logic [RETRY_STEP_W-1:0]   pair_retry_step;
    logic [SLOTS_PER_PAGE-1:0] pair_retry_mask;
    logic                      pair_retry_soft;
    pnf_opclass_e              own_class;
    logic                      own_scope;
    logic [EPOCH_W-1:0]        own_epoch;
    logic                      own_buf;
    logic [BLOCK_W-1:0]        own_block;
    logic [PAGE_W-1:0]         own_page;
    logic                      own_scramble;
    logic                      own_retried;
    logic                      seq_busy;
    logic                      final_early;
    logic                      mate_hold;
    logic                      resetting;
    logic                      reset_scope;
    logic                      reset_pending;
    logic [TAG_W-1:0]          reset_tag;
    logic [EPOCH_W-1:0]        reset_epoch;
    logic                      failed;
    logic [3:0]                consecutive_reads;
    logic                      retry_pending;
    logic [RETRY_STEP_W-1:0]   retry_step;
    logic [SLOTS_PER_PAGE-1:0] retry_mask;
    logic                      retry_soft;
    logic                      park_valid;
    pnf_sched_park_e           park_state;
    logic [TAG_W-1:0]          park_tag;
    logic                      park_pair_valid;
    logic [TAG_W-1:0]          park_pair_tag;
    pnf_opclass_e              park_class;
    logic                      park_scope;
    logic [EPOCH_W-1:0]        park_epoch;
    logic                      park_buf;
    logic [BLOCK_W-1:0]        park_block;
    logic [PAGE_W-1:0]         park_page;
    logic [2:0]                suspend_count;
    logic [2:0]                reads_served;
    logic                      half_ended;
  } pnf_sched_lun_t;

  // default-offset restore owed on a CE, held from the moment it is owed to its terminal event
  typedef struct packed {
    logic               valid;
    logic               busy;
    logic               lun;
    logic               scope;
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0]  page;
  } pnf_sched_restore_t;

  // what one LUN tells its CE mate
  typedef struct packed {
    logic hold_set;
    logic hold_release;
    logic reset_set;
    logic reset_clear;
    logic free;
    logic failed;
    logic seq_busy;
    logic park_valid;
    logic reset_idle;
    logic resetting;
    logic held_read;
    logic reset_due;
    logic reset_auto;
  } pnf_sched_mate_t;

  // op handed to a LUN by a pick commit or a staged program dispatch
  typedef struct packed {
    pnf_sched_action_e  action;
    logic [TAG_W-1:0]   tag;
    pnf_opclass_e       opclass;
    logic               scope;
    logic [EPOCH_W-1:0] epoch;
    logic               buf_id;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0]  page;
    logic               scramble;
    logic               pair_valid;
    logic [TAG_W-1:0]   pair_tag;
    logic               pair_buf;
    logic [BLOCK_W-1:0] pair_block;
  } pnf_sched_grant_t;

  // the picked LUN, its CE mate, its channel and the channel's configuration, copied one stage
  // before the commit
  typedef struct packed {
    logic                   free;
    logic                   read_ok;
    logic                   parked_read;
    logic                   suspend_ok;
    logic                   stageable;
    logic                   reset_idle;
    logic                   mate_reset_idle;
    logic                   reset_hold;
    logic                   scope_free;
    logic                   failed;
    logic                   buf_available;
    logic                   buf_idle;
    logic                   new_read_buffer;
    logic                   first_free_buf;
    logic                   staged_valid;
    logic                   ch_busy;
    logic                   suspend_wait;
    logic [EPOCH_W-1:0]     epoch;
    logic [NUM_ENTRIES-1:0] entry_valid;
    logic [NUM_ENTRIES-1:0] entry_scope;
  } pnf_sched_copy_t;

  // a commit, written to the table, the LUN and the channel one clock later
  typedef struct packed {
    logic [T_LEVEL_W-1:0] t_level;
    logic [T_LEVEL_W-1:0] pair_t_level;
    pnf_sched_grant_t     grant;
    pnf_seq_op_t          op;
  } pnf_sched_commit_t;

  typedef struct packed {
    logic                valid;
    logic                ready;
    logic [TAG_W-1:0]    tag;
    logic [CLUN_W-1:0]   lun;
    logic                buf_id;
    logic [EPOCH_W-1:0]  epoch;
    logic [BLOCK_W-1:0]  block;
    logic [PAGE_W-1:0]   page;
    logic                scramble;
    logic                pair_valid;
    logic                pair_ready;
    logic [TAG_W-1:0]    pair_tag;
    logic [BLOCK_W-1:0]  pair_block;
  } pnf_sched_staged_t;

  // Lowest set bit of a tag vector, as a tree of 16 groups of 16. A table with fewer tags passes its
  // vector zero-extended.
  function automatic logic [TAG_W-1:0] first_set(input logic [NUM_TAGS-1:0] bits);
    logic [15:0]      group_any;
    logic [15:0][3:0] group_index;
    logic [3:0]       group;
    for (int g = 0; g < 16; g++) begin
      group_any[g] = |bits[16*g+:16];
      group_index[g] = '0;
      for (int i = 15; i >= 0; i--) begin
        if (bits[16*g+i]) begin
          group_index[g] = 4'(i);
        end
      end
    end
    group = '0;
    for (int g = 15; g >= 0; g--) begin
      if (group_any[g]) begin
        group = 4'(g);
      end
    end
    return {group, group_index[group]};
  endfunction

  function automatic pnf_sched_group_e group_of(input pnf_opclass_e opclass);
    unique case (opclass)
      CLS_READ: return GRP_READ;
      CLS_PROGRAM: return GRP_PROGRAM;
      CLS_RESET: return GRP_RESET;
      default: return GRP_OTHER;
    endcase
  endfunction

  function automatic pnf_entry_e entry_of(input pnf_opclass_e opclass);
    unique case (opclass)
      CLS_READ: return EP_READ;
      CLS_PROGRAM: return EP_PROGRAM;
      CLS_ERASE: return EP_ERASE;
      CLS_READ_ID: return EP_READ_ID;
      CLS_STATUS: return EP_READ_STATUS;
      CLS_RESET: return EP_RESET;
      default: return EP_FEATURE;
    endcase
  endfunction

endpackage

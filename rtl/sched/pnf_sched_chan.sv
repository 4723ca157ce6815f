module pnf_sched_chan
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS
) (
  input  logic clk,
  input  logic rst_n,

  // sequencer
  output logic        sched_seq_valid,
  input  logic        seq_sched_ready,
  output pnf_seq_op_t sched_seq_op,
  input  logic        seq_sched_init_done,

  // configuration
  input  logic [EPOCH_W-1:0] cfg_epoch,
  input  pnf_entry_table_t [1:0] cfg_entries,
  input  logic               mark,

  // LUNs of the channel
  input  pnf_sched_lun_t [LUNS_PER_CH-1:0] lun_state,
  input  logic [LUNS_PER_CH-1:0]           want_reset,
  input  logic [LUNS_PER_CH-1:0]           want_resume,
  input  logic [LUNS_PER_CH-1:0]           want_retry,
  input  logic [LUNS_PER_CH-1:0]           want_staged,
  input  logic [LUNS_PER_CH-1:0]           retry_withdraw,
  input  logic [LUNS_PER_CH-1:0]           retry_withdraw_timeout,
  input  logic [LUNS_PER_CH-1:0]           lun_failed,
  input  logic [LUNS_PER_CH-1:0][TAG_W-1:0]   suspend_tag,
  input  logic [LUNS_PER_CH-1:0][EPOCH_W-1:0] suspend_epoch,
  input  logic [LUNS_PER_CH-1:0][BLOCK_W-1:0] suspend_block,
  input  logic [LUNS_PER_CH-1:0][PAGE_W-1:0]  suspend_page,
  input  logic [LUNS_PER_CH-1:0]           buf_free,
  input  logic [LUNS_PER_CH-1:0]           buf_free_id,
  input  logic [LUNS_PER_CH-1:0]           bank_release,
  input  logic [LUNS_PER_CH-1:0]           bank_release_id,
  input  logic [LUNS_PER_CH-1:0]           restore_owe,
  input  logic [LUNS_PER_CH-1:0]           restore_end,
  input  logic [LUNS_PER_CH-1:0]           restore_stopped,
  output logic [LUNS_PER_CH-1:0]           restore_hold,
  output logic [LUNS_PER_CH-1:0]           restore_ce,
  output logic [LUNS_PER_CH-1:0]           restore_running,

  // commit write on this channel, and a pick of it between its copy and its write
  input  logic              commit_here,
  input  logic              pick_here,
  // the class is already in the op
  /* verilator lint_off UNUSEDSIGNAL */
  input  pnf_sched_grant_t  commit_grant,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [CLUN_W-1:0] commit_clun,
  input  pnf_seq_op_t       commit_op,

  // staged program
  input  logic [NUM_TAGS-1:0] entry_marked,
  input  logic                staged_notice,
  input  logic                staged_notice_retire,
  input  logic                staged_notice_buf,
  input  logic                staged_drop_go,
  input  logic                staged_set,
  output pnf_sched_staged_t   staged_q,
  output logic                staged_scope,
  output logic                staged_drop,
  output logic                staged_want,

  // buffers and banks
  input  logic release_valid,
  input  logic release_buf,
  input  logic assign_taken,
  input  logic retire_counted,
  input  logic retire_bank,
  output logic buf_available,
  output logic buf_idle,
  output logic first_free_buf,
  output logic [BUFS_PER_CH-1:0] buf_busy_q,
  output logic [1:0][BANK_COUNT_W-1:0] bank_count_q,
  output logic [1:0] bank_busy,

  // direct dispatch to one LUN
  output logic              busy,
  output logic              direct_valid,
  output pnf_sched_direct_e direct_kind,
  output logic [CLUN_W-1:0] direct_clun,
  output logic              direct_scope,
  output logic [EPOCH_W-1:0] direct_epoch
);

  logic        op_valid_q;
  logic        op_waits_assign_q;
  pnf_seq_op_t op_q;
  logic        follow_valid_q;
  pnf_seq_op_t follow_q;
  logic        op_taken;

  localparam int unsigned CES = LUNS_PER_CH / LUNS_PER_CE;

  assign busy = op_valid_q | follow_valid_q;
  assign op_taken = sched_seq_valid & seq_sched_ready;

  // owed restores, one record per CE
  pnf_sched_restore_t [CES-1:0]         restore_q;
  logic               [LUNS_PER_CH-1:0] want_restore;
  logic               [CES-1:0]         restore_taken;
  logic               [CES-1:0]         restore_owed;
  logic               [CES-1:0]         restore_release;

  // direct dispatch: die reset, restore, resume, then retry steps
  logic [LUNS_PER_CH-1:0] want;
  logic [CLUN_W-1:0]      want_index;
  logic                   open;

  // the op register is left to the pick pipeline from the copy stage of a pick of this channel until its
  // write, committed or not, so that no direct load waits on the commit decision
  assign open = seq_sched_init_done & ~busy & ~pick_here;

  always_comb begin
    direct_kind = DIR_RETRY;
    want = want_retry;
    if (|want_reset) begin
      direct_kind = DIR_RESET;
      want = want_reset;
    end else if (|want_restore) begin
      direct_kind = DIR_RESTORE;
      want = want_restore;
    end else if (|want_resume) begin
      direct_kind = DIR_RESUME;
      want = want_resume;
    end
    want_index = '0;
    for (int k = LUNS_PER_CH - 1; k >= 0; k--) begin
      if (want[k]) begin
        want_index = CLUN_W'(k);
      end
    end
  end

  assign direct_valid = open & (|want);
  assign direct_clun = want_index;
  assign direct_epoch = cfg_epoch;
  assign direct_scope = cfg_entries[cfg_epoch[0]][EP_LUN_RESET].target_scope;

  for (genvar e = 0; e < CES; e++) begin : g_restore
    pnf_sched_restore_t restore_d;
    // only the busy, park, failed and read fields of the LUNs are read
    /* verilator lint_off UNUSEDSIGNAL */
    pnf_sched_lun_t     owner;
    pnf_sched_lun_t     mate;
    pnf_sched_lun_t     source;
    /* verilator lint_on UNUSEDSIGNAL */
    logic               owe_lun;
    logic               owner_busy;
    logic               mate_busy;

    assign owe_lun = restore_owe[2*e+1];
    assign source = lun_state[2*e+int'(owe_lun)];
    assign owner = lun_state[2*e+int'(restore_q[e].lun)];
    assign mate = lun_state[2*e+int'(!restore_q[e].lun)];
    assign owner_busy = owner.seq_busy || (owner.park_valid && (owner.park_state != PARK_PARKED));
    assign mate_busy = mate.seq_busy || (mate.park_valid && (mate.park_state != PARK_PARKED));
    assign restore_owed[e] = restore_owe[2*e] || restore_owe[2*e+1];
    assign restore_taken[e] = direct_valid && (direct_kind == DIR_RESTORE) && (want_index[CLUN_W-1:1] == CE_W'(e));

    // A target-scope restore waits until the mate has no suspend, suspension read or resumed op in the
    // sequencer, and the mate takes no new step of its suspension while the restore holds it.
    for (genvar i = 0; i < LUNS_PER_CE; i++) begin : g_lun
      assign want_restore[2*e+i] = restore_q[e].valid && !restore_q[e].busy && (restore_q[e].lun == 1'(i))
                                 && !owner.failed && !owner_busy && (!restore_q[e].scope || !mate_busy)
                                 && !lun_state[2*e].resetting && !lun_state[2*e].reset_pending
                                 && !lun_state[2*e+1].resetting && !lun_state[2*e+1].reset_pending;
      assign restore_hold[2*e+i] = restore_q[e].valid && ((restore_q[e].lun == 1'(i)) || restore_q[e].scope);
      assign restore_ce[2*e+i] = restore_q[e].valid;
      assign restore_running[2*e+i] = restore_q[e].busy;
    end

    // the restore runs on the read's epoch and holds both LUNs when either retry entry has target scope
    always_comb begin
      restore_d = restore_q[e];
      restore_release[e] = 1'b0;
      if (restore_owed[e]) begin
        restore_d = '{
          valid: 1'b1,
          busy: 1'b0,
          lun: owe_lun,
          scope:
          cfg_entries[source.own_epoch[0]][EP_RETRY_READ].target_scope
          ||
          cfg_entries[source.own_epoch[0]][EP_RETRY_RESTORE].target_scope,
          tag: source.own_tag,
          epoch: source.own_epoch,
          block: source.own_block,
          page: source.own_page
        };
      end else if (restore_q[e].valid) begin
        if (restore_taken[e]) begin
          restore_d.busy = 1'b1;
        end
        if (restore_stopped[2*e+int'(restore_q[e].lun)]) begin
          restore_d.busy = 1'b0;
        end
        if (restore_end[2*e+int'(restore_q[e].lun)] || owner.failed) begin
          restore_d.valid = 1'b0;
          restore_d.busy = 1'b0;
          restore_release[e] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restore_q[e] <= '0;
      end else begin
        restore_q[e] <= restore_d;
      end
    end
  end

  // staged program goes when its LUN is free and reads are not due first
  assign staged_scope = cfg_entries[staged_q.epoch[0]][EP_PROGRAM].target_scope;
  assign staged_drop = staged_q.valid & staged_q.ready & (entry_marked[staged_q.tag] | lun_failed[staged_q.lun]);
  assign staged_want = staged_q.valid & staged_q.ready & (~staged_q.pair_valid | staged_q.pair_ready)
                     & ~staged_drop & ~mark & want_staged[staged_q.lun] & open & ~(|want);

  // op to load
  // only the fields of the chosen op are read
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_sched_lun_t direct_lun;
  pnf_sched_restore_t direct_restore;
  /* verilator lint_on UNUSEDSIGNAL */
  pnf_seq_op_t    direct_op;
  pnf_seq_op_t    staged_op;
  pnf_seq_op_t    suspend_op;
  logic           load;

  assign direct_lun = lun_state[want_index];
  assign direct_restore = restore_q[want_index[CLUN_W-1:1]];

  always_comb begin
    direct_op = '0;
    direct_op.lun = want_index;
    unique case (direct_kind)
      DIR_RESET: begin
        direct_op.tag = direct_lun.reset_tag;
        direct_op.entry = EP_LUN_RESET;
        direct_op.epoch = cfg_epoch;
      end
      DIR_RESTORE: begin
        direct_op.tag = direct_restore.tag;
        direct_op.entry = EP_RETRY_RESTORE;
        direct_op.block = direct_restore.block;
        direct_op.page = direct_restore.page;
        direct_op.epoch = direct_restore.epoch;
      end
      DIR_RESUME: begin
        direct_op.tag = direct_lun.park_tag;
        direct_op.entry = EP_RESUME;
        direct_op.block = direct_lun.park_block;
        direct_op.page = direct_lun.park_page;
        direct_op.epoch = direct_lun.park_epoch;
      end
      default: begin
        direct_op.tag = direct_lun.own_tag;
        direct_op.entry = EP_RETRY_READ;
        direct_op.block = direct_lun.own_block;
        direct_op.page = direct_lun.own_page;
        direct_op.epoch = direct_lun.own_epoch;
        direct_op.buf_id = direct_lun.own_buf;
        direct_op.scramble = direct_lun.own_scramble;
        direct_op.retry_step = direct_lun.retry_step;
        direct_op.slot_mask = direct_lun.retry_mask;
        direct_op.soft_step = direct_lun.retry_soft;
        direct_op.withdraw = retry_withdraw[want_index];
        direct_op.withdraw_timeout = retry_withdraw[want_index] && retry_withdraw_timeout[want_index];
      end
    endcase
  end

  always_comb begin
    staged_op = '0;
    staged_op.tag = staged_q.tag;
    staged_op.entry = EP_PROGRAM;
    staged_op.lun = staged_q.lun;
    staged_op.block = staged_q.block;
    staged_op.page = staged_q.page;
    staged_op.epoch = staged_q.epoch;
    staged_op.buf_id = staged_q.buf_id;
    staged_op.scramble = staged_q.scramble;
    staged_op.pair_valid = staged_q.pair_valid;
    staged_op.pair_tag = staged_q.pair_tag;
    staged_op.pair_block = staged_q.pair_block;
    staged_op.pair_buf_id = !staged_q.buf_id;
  end

  // the suspend carries the running op's tag and epoch, the read follows it
  always_comb begin
    suspend_op = '0;
    suspend_op.tag = suspend_tag[commit_clun];
    suspend_op.entry = EP_SUSPEND;
    suspend_op.lun = commit_clun;
    suspend_op.block = suspend_block[commit_clun];
    suspend_op.page = suspend_page[commit_clun];
    suspend_op.epoch = suspend_epoch[commit_clun];
  end

  // op and follow registers
  logic commit_load;

  assign commit_load = commit_here && (commit_grant.action != ACT_STAGE);
  assign load = commit_load | direct_valid | staged_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_waits_assign_q <= 1'b0;
      follow_valid_q <= 1'b0;
    end else begin
      if (load) begin
        op_valid_q <= 1'b1;
        op_waits_assign_q <= commit_load && (commit_grant.action inside {ACT_READ, ACT_SUSPEND});
        follow_valid_q <= commit_load && (commit_grant.action == ACT_SUSPEND);
      end else if (op_taken) begin
        op_valid_q <= follow_valid_q;
        follow_valid_q <= 1'b0;
      end else if (assign_taken) begin
        op_waits_assign_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_load) begin
      op_q <= (commit_grant.action == ACT_SUSPEND) ? suspend_op : commit_op;
      follow_q <= commit_op;
    end else if (direct_valid) begin
      op_q <= direct_op;
    end else if (staged_set) begin
      op_q <= staged_op;
    end else if (op_taken && follow_valid_q) begin
      op_q <= follow_q;
    end
  end

  // a read and a suspend wait until the read's buffer assign is taken
  assign sched_seq_valid = op_valid_q & ~op_waits_assign_q;
  assign sched_seq_op = op_q;

  // staged record
  // A program pair is staged in both buffers, the second half in the other
  // buffer. When the first half leaves early, the second takes its place.
  pnf_sched_staged_t staged_d;
  logic              notice_second;

  assign notice_second = staged_q.pair_valid && (staged_notice_buf != staged_q.buf_id);

  always_comb begin
    staged_d = staged_q;
    if (commit_here && (commit_grant.action == ACT_STAGE)) begin
      staged_d = '{
        valid: 1'b1,
        ready: 1'b0,
        tag: commit_grant.tag,
        lun: commit_clun,
        buf_id: commit_grant.buf_id,
        epoch: commit_grant.epoch,
        block: commit_grant.block,
        page: commit_grant.page,
        scramble: commit_grant.scramble,
        pair_valid: commit_grant.pair_valid,
        pair_ready: 1'b0,
        pair_tag: commit_grant.pair_tag,
        pair_block: commit_grant.pair_block
      };
    end else if (staged_set) begin
      staged_d.valid = 1'b0;
    end else begin
      if (staged_notice && notice_second) begin
        staged_d.pair_ready = 1'b1;
      end else if (staged_notice) begin
        staged_d.ready = 1'b1;
      end

      // second half out
      if (staged_notice_retire && notice_second) begin
        staged_d.pair_valid = 1'b0;
      end

      // first half out, the second half moves up
      if ((staged_notice_retire && !notice_second) || staged_drop_go) begin
        if (staged_q.pair_valid) begin
          staged_d.tag = staged_q.pair_tag;
          staged_d.buf_id = !staged_q.buf_id;
          staged_d.block = staged_q.pair_block;
          staged_d.ready = staged_d.pair_ready;
          staged_d.pair_valid = 1'b0;
          staged_d.pair_ready = 1'b0;
        end else begin
          staged_d.valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= '0;
    end else begin
      staged_q <= staged_d;
    end
  end

  // buffers
  logic [BUFS_PER_CH-1:0] buf_set;
  logic [BUFS_PER_CH-1:0] buf_clear;

  always_comb begin
    buf_set = '0;
    buf_clear = '0;
    if (commit_here && (commit_grant.action inside {ACT_READ, ACT_SUSPEND, ACT_STAGE})) begin
      buf_set[commit_grant.buf_id] = 1'b1;
      if (commit_grant.pair_valid) begin
        buf_set[!commit_grant.buf_id] = 1'b1;
      end
    end
    if (release_valid) begin
      buf_clear[release_buf] = 1'b1;
    end
    if (staged_notice_retire) begin
      buf_clear[staged_notice_buf] = 1'b1;
    end
    if (staged_drop_go) begin
      buf_clear[staged_q.buf_id] = 1'b1;
    end
    for (int k = 0; k < LUNS_PER_CH; k++) begin
      if (buf_free[k]) begin
        buf_clear[buf_free_id[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy_q <= '0;
    end else begin
      buf_busy_q <= (buf_busy_q & ~buf_clear) | buf_set;
    end
  end

  assign buf_available = ~&buf_busy_q;
  assign buf_idle = ~|buf_busy_q;
  assign first_free_buf = buf_busy_q[0];

  // bank counts: an op counts from dispatch, or staging, until it is final, and an owed restore from the
  // clock it is owed until its terminal event
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [1:0]              add;
    logic                    sub_retire;
    logic                    sub_lun;
    logic [BANK_COUNT_W-1:0] restore_add;
    logic [BANK_COUNT_W-1:0] restore_sub;

    always_comb begin
      add = '0;
      if (commit_here && (commit_grant.epoch[0] == b[0])) begin
        add = commit_grant.pair_valid ? 2'd2 : 2'd1;
      end
      if (direct_valid && (direct_kind == DIR_RESET) && (cfg_epoch[0] == b[0])) begin
        add = 2'd1;
      end
      sub_lun = 1'b0;
      for (int k = 0; k < LUNS_PER_CH; k++) begin
        if (bank_release[k] && (bank_release_id[k] == b[0])) begin
          sub_lun = 1'b1;
        end
      end
      restore_add = '0;
      restore_sub = '0;
      for (int e = 0; e < CES; e++) begin
        if (restore_owed[e] && (lun_state[2*e+int'(restore_owe[2*e+1])].own_epoch[0] == b[0])) begin
          restore_add = restore_add + 1'b1;
        end
        if (restore_release[e] && (restore_q[e].epoch[0] == b[0])) begin
          restore_sub = restore_sub + 1'b1;
        end
      end
    end

    assign sub_retire = retire_counted && (retire_bank == b[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_count_q[b] <= '0;
      end else if ((add != '0) || sub_retire || sub_lun || (restore_add != '0) || (restore_sub != '0)) begin
        bank_count_q[b] <= bank_count_q[b] + BANK_COUNT_W'(add) + restore_add
                         - BANK_COUNT_W'(sub_retire) - BANK_COUNT_W'(sub_lun) - restore_sub;
      end
    end

    assign bank_busy[b] = |bank_count_q[b];
  end

endmodule

module pnf_sched_fv
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned FV_TAGS = 4,
  parameter bit CHECK_DISPATCH = 1'b1,
  parameter bit CHECK_RETIRE = 1'b1,
  parameter bit CHECK_PICK = 1'b1,
  parameter bit CHECK_LIVE = 1'b1,
  parameter bit CHECK_STATE = 1'b1,
  parameter bit ASSUME_STATE = 1'b0,
  parameter int unsigned LIVE_CLOCKS = 8 * (1 + 4) + 2,
  localparam int unsigned FV_TAG_W = $clog2(FV_TAGS),
  localparam int unsigned FV_CH = 1,
  localparam int unsigned RETIRE_CLOCKS = FV_CH + 4,
  localparam int unsigned PICK_CLOCKS = 8 * (FV_CH + 4) + 2,
  localparam int unsigned FV_LUNS = FV_CH * LUNS_PER_CH
) (
  input logic clk,

  // intake
  input logic                fe_valid,
  input logic [FV_TAG_W-1:0] fe_tag,
  input pnf_opclass_e        fe_class,
  input logic                fe_lun,
  input logic                fe_block,
  input logic [PAGE_W-1:0]   fe_page,

  // sequencer of channel 0
  input logic                seq_ready,
  input logic                evt_valid,
  input logic [FV_TAG_W-1:0] evt_tag,
  input pnf_status_e         evt_status,

  // data mover
  input logic assign_ready,
  input logic staged_valid,
  input logic staged_buf,
  input logic staged_error,
  input logic release_valid,
  input logic release_buf,

  // read recovery
  input logic                final_valid,
  input logic [FV_TAG_W-1:0] final_tag,

  input logic cmpl_ready,

  // configuration of channel 0 and its two LUNs
  input logic             [EPOCH_W-1:0] epoch,
  input pnf_entry_table_t [1:0]         entries_in,
  input logic                           offline,
  input logic                           abort,
  input pnf_lun_limits_t  [1:0]         limits
);

  // one reset clock, then free running
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // design ports
  logic                                  sched_fe_ready;
  pnf_sched_entry_t                      fe_entry;
  logic              [FV_CH-1:0]         sched_seq_valid;
  pnf_seq_op_t       [FV_CH-1:0]         sched_seq_op;
  logic              [FV_CH-1:0]         sched_seq_evt_ready;
  pnf_seq_evt_t      [FV_CH-1:0]         seq_evt;
  logic                                  assign_valid;
  pnf_buf_assign_t                       assign_record;
  logic                                  staged_ready;
  logic                                  release_ready;
  logic                                  retry_ready;
  logic                                  final_ready;
  pnf_read_final_t                       final_record;
  logic                                  cmpl_valid;
  pnf_done_t                             cmpl_done;
  pnf_entry_table_t  [FV_CH-1:0][1:0]    entries;
  pnf_lun_limits_t   [FV_LUNS-1:0]       lun_limits;
  logic              [FV_LUNS-1:0]       lun_failed;
  logic              [FV_CH-1:0][1:0]    bank_busy;
  logic              [FV_CH-1:0]         sweep_busy;

  always_comb begin
    fe_entry = '0;
    fe_entry.tag = TAG_W'(fe_tag);
    fe_entry.opclass = fe_class;
    fe_entry.lun.lun = fe_lun;
    fe_entry.block = BLOCK_W'(fe_block);
    fe_entry.page = fe_page;
  end

  // no suspension and no pairs
  always_comb begin
    entries = '0;
    entries[0] = entries_in;
    for (int b = 0; b < 2; b++) begin
      entries[0][b][EP_SUSPEND].valid = 1'b0;
      entries[0][b][EP_MP_FIRST].valid = 1'b0;
    end
    lun_limits = '0;
    lun_limits[0] = limits[0];
    lun_limits[1] = limits[1];
  end

  // environment view of each tag
  logic [FV_TAGS-1:0]      env_in_q;
  pnf_opclass_e            env_class_q [FV_TAGS];
  logic [FV_TAGS-1:0]      env_lun_q;
  pnf_entry_e              env_entry_q [FV_TAGS];
  logic [FV_TAGS-1:0]      env_running_q;
  logic [FV_TAGS-1:0]      env_final_owed_q;
  logic [FV_TAGS-1:0]      env_buf_q;
  logic [1:0]              notice_owed_q;
  logic [1:0]              release_owed_q;
  logic [1:0]              release_ok_q;

  always_comb begin
    seq_evt = '0;
    seq_evt[0].tag = TAG_W'(evt_tag);
    seq_evt[0].lun = CLUN_W'(env_lun_q[evt_tag]);
    seq_evt[0].entry = env_entry_q[evt_tag];
    seq_evt[0].kind = (env_class_q[evt_tag] == CLS_READ) ? EVT_DOUT_DONE : EVT_DONE;
    seq_evt[0].status = evt_status;
    final_record = '0;
    final_record.tag = TAG_W'(final_tag);
    final_record.buf_id = env_buf_q[final_tag];
  end

  pnf_sched #(
    .NUM_CH  (FV_CH),
    .NUM_TAGS(FV_TAGS),
    .NUM_CE  (1)
  ) u_sched (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .fe_sched_valid            (fe_valid),
    .sched_fe_ready            (sched_fe_ready),
    .fe_sched_entry            (fe_entry),
    .sched_seq_valid           (sched_seq_valid),
    .seq_sched_ready           (seq_ready),
    .sched_seq_op              (sched_seq_op),
    .seq_sched_init_done       (1'b1),
    .seq_sched_evt_valid       (evt_valid),
    .sched_seq_evt_ready       (sched_seq_evt_ready),
    .seq_sched_evt             (seq_evt),
    .sched_dmover_assign_valid (assign_valid),
    .dmover_sched_assign_ready (assign_ready),
    .sched_dmover_assign       (assign_record),
    .dmover_sched_staged_valid (staged_valid),
    .sched_dmover_staged_ready (staged_ready),
    .dmover_sched_staged       ('{ch: '0, buf_id: staged_buf, host_error: staged_error}),
    .dmover_sched_release_valid(release_valid),
    .sched_dmover_release_ready(release_ready),
    .dmover_sched_release      ('{ch: '0, buf_id: release_buf, host_error: 1'b0}),
    .rrm_sched_retry_valid     (1'b0),
    .sched_rrm_retry_ready     (retry_ready),
    .rrm_sched_retry           ('0),
    .rrm_sched_final_valid     (final_valid),
    .sched_rrm_final_ready     (final_ready),
    .rrm_sched_final           (final_record),
    .sched_soft_req            (),
    .soft_sched_grant          ('0),
    .sched_cmpl_valid          (cmpl_valid),
    .cmpl_sched_ready          (cmpl_ready),
    .sched_cmpl_done           (cmpl_done),
    .cfg_ch_epoch              (epoch),
    .cfg_ch_entries            (entries),
    .cfg_ch_offline            (offline),
    .cfg_ch_abort              (abort),
    .cfg_lun_limits            (lun_limits),
    .cfg_lun_clear_failed      ('0),
    .sched_cfg_lun_failed      (lun_failed),
    .sched_cfg_bank_busy       (bank_busy),
    .sched_cfg_sweep_busy      (sweep_busy)
  );

  // handshakes
  logic intake;
  logic dispatch;
  logic command;
  logic event_taken;
  logic final_taken;
  logic assign_taken;
  logic notice_taken;
  logic release_taken;

  assign intake = fe_valid && sched_fe_ready;
  assign dispatch = sched_seq_valid[0] && seq_ready;
  assign command = dispatch && (sched_seq_op[0].entry inside {EP_READ, EP_PROGRAM, EP_ERASE, EP_READ_ID,
                                                              EP_READ_STATUS, EP_FEATURE});
  assign event_taken = evt_valid && sched_seq_evt_ready[0];
  assign final_taken = final_valid && final_ready;
  assign assign_taken = assign_valid && assign_ready;
  assign notice_taken = staged_valid && staged_ready;
  assign release_taken = release_valid && release_ready;

  // design events seen by the properties
  logic                retire;
  logic [TAG_W-1:0]    retire_tag;
  logic                commit;
  logic [TAG_W-1:0]    commit_tag;
  logic                run;
  logic [TAG_W-1:0]    run_tag;
  logic [FV_TAG_W-1:0] op_tag;

  assign retire = u_sched.retire_valid;
  assign retire_tag = u_sched.retire_tag;
  assign commit = u_sched.set_valid;
  assign commit_tag = u_sched.set_tag;
  assign run = u_sched.run_valid;
  assign run_tag = u_sched.run_tag;
  assign op_tag = FV_TAG_W'(sched_seq_op[0].tag);

  // environment model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_in_q <= '0;
      env_lun_q <= '0;
      env_running_q <= '0;
      env_final_owed_q <= '0;
      env_buf_q <= '0;
      notice_owed_q <= '0;
      release_owed_q <= '0;
      release_ok_q <= '0;
      for (int t = 0; t < FV_TAGS; t++) begin
        env_class_q[t] <= CLS_READ;
        env_entry_q[t] <= EP_READ;
      end
    end else begin
      if (intake) begin
        env_in_q[fe_tag] <= 1'b1;
        env_class_q[fe_tag] <= fe_class;
        env_lun_q[fe_tag] <= fe_lun;
      end
      if (retire && (retire_tag < TAG_W'(FV_TAGS))) begin
        env_in_q[FV_TAG_W'(retire_tag)] <= 1'b0;
      end
      if (command) begin
        env_running_q[op_tag] <= 1'b1;
        env_entry_q[op_tag] <= sched_seq_op[0].entry;
        env_final_owed_q[op_tag] <= sched_seq_op[0].entry == EP_READ;
      end
      if (event_taken) begin
        env_running_q[evt_tag] <= 1'b0;
        if (env_class_q[evt_tag] == CLS_READ) begin
          release_ok_q[env_buf_q[evt_tag]] <= 1'b1;
        end
      end
      if (final_taken) begin
        env_final_owed_q[final_tag] <= 1'b0;
      end
      if (assign_taken) begin
        env_buf_q[FV_TAG_W'(assign_record.tag)] <= assign_record.buf_id;
        if (assign_record.is_program) begin
          notice_owed_q[assign_record.buf_id] <= 1'b1;
        end else begin
          release_owed_q[assign_record.buf_id] <= 1'b1;
        end
      end
      if (notice_taken) begin
        notice_owed_q[staged_buf] <= 1'b0;
      end
      if (release_taken) begin
        release_owed_q[release_buf] <= 1'b0;
        release_ok_q[release_buf] <= 1'b0;
      end
    end
  end

  // interface rules of the neighbours
  always_comb begin
    if (rst_n) begin
      assume (!fe_valid || (!env_in_q[fe_tag] && !env_running_q[fe_tag] && !env_final_owed_q[fe_tag]));
      assume (fe_class inside {CLS_READ, CLS_PROGRAM, CLS_ERASE, CLS_READ_ID, CLS_STATUS, CLS_FEATURE});
      assume (!evt_valid || env_running_q[evt_tag]);
      assume (!final_valid || env_final_owed_q[final_tag]);
      assume (!staged_valid || notice_owed_q[staged_buf]);
      assume (!release_valid || (release_owed_q[release_buf] && release_ok_q[release_buf]));
    end
  end

  // The invariants and the pick bound are proved by the pick task and may be assumed by a task that only
  // needs them as induction hypotheses.
  `define FV_INVARIANT(expr) if (ASSUME_STATE) assume (expr); else assert (expr)

  // property state per tag
  logic [FV_TAGS-1:0]         committed_q;
  logic [FV_TAGS-1:0]         dispatched_q;
  logic [FV_TAGS-1:0]         done_q;
  logic [FV_TAGS-1:0][3:0]    retire_wait_q;
  logic [FV_TAGS-1:0][FV_TAG_W:0] passed_q;
  logic [FV_TAGS-1:0]         eligible;
  logic [FV_TAGS-1:0]         read_ended_q;
  logic [FV_TAGS-1:0]         read_final_q;

  always_comb begin
    for (int t = 0; t < FV_TAGS; t++) begin
      eligible[t] = u_sched.entry_valid[t] && u_sched.entry_head[t] && !u_sched.entry_marked[t]
                  && (u_sched.entry_phase[t] == PH_QUEUED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
      dispatched_q <= '0;
      done_q <= '0;
      retire_wait_q <= '0;
      passed_q <= '0;
      read_ended_q <= '0;
      read_final_q <= '0;
    end else begin
      for (int t = 0; t < FV_TAGS; t++) begin
        // committed to run, dispatched, and due to retire
        if (intake && (fe_tag == FV_TAG_W'(t))) begin
          committed_q[t] <= 1'b0;
          dispatched_q[t] <= 1'b0;
          read_ended_q[t] <= 1'b0;
          read_final_q[t] <= 1'b0;
        end
        if ((commit && (commit_tag == TAG_W'(t)) && (u_sched.set_phase == PH_RUNNING))
            || (run && (run_tag == TAG_W'(t)))) begin
          committed_q[t] <= 1'b1;
        end
        if (command && (op_tag == FV_TAG_W'(t))) begin
          dispatched_q[t] <= 1'b1;
        end
        if (event_taken && (evt_tag == FV_TAG_W'(t)) && (env_class_q[t] == CLS_READ)) begin
          read_ended_q[t] <= 1'b1;
        end
        if (final_taken && (final_tag == FV_TAG_W'(t))) begin
          read_final_q[t] <= 1'b1;
        end
        if (retire && (retire_tag == TAG_W'(t))) begin
          done_q[t] <= 1'b0;
          retire_wait_q[t] <= '0;
        end else if ((event_taken && (evt_tag == FV_TAG_W'(t)) && (env_class_q[t] != CLS_READ))
                     || (env_in_q[t] && read_ended_q[t] && read_final_q[t])) begin
          done_q[t] <= 1'b1;
        end
        if (done_q[t] && !(retire && (retire_tag == TAG_W'(t)))) begin
          retire_wait_q[t] <= retire_wait_q[t] + 1'b1;
        end

        // commits of other entries of the LUN and group while the entry stays eligible
        if (!eligible[t]) begin
          passed_q[t] <= '0;
        end else if (commit && (commit_tag != TAG_W'(t)) && (u_sched.take_lun == u_sched.entry_lun[t])
                     && (u_sched.take_group == group_of(u_sched.entry_class[t]))) begin
          passed_q[t] <= passed_q[t] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a command goes to the sequencer once, and only after its commit
      if (CHECK_DISPATCH) begin
        assert (!command || (committed_q[op_tag] && !dispatched_q[op_tag]));
        assert (!command || (sched_seq_op[0].tag < TAG_W'(FV_TAGS)));
        for (int t = 0; t < FV_TAGS; t++) begin
          assert (!(retire && (retire_tag == TAG_W'(t)) && committed_q[t]) || dispatched_q[t]);
        end
      end

      // an accepted tag retires once, and soon after its terminal event
      if (CHECK_RETIRE) begin
        assert (!retire || ((retire_tag < TAG_W'(FV_TAGS)) && env_in_q[FV_TAG_W'(retire_tag)]));
        for (int t = 0; t < FV_TAGS; t++) begin
          assert (retire_wait_q[t] < 4'(RETIRE_CLOCKS));
        end
      end

      // a head that stays eligible is passed over by at most one commit of every other tag
      if (CHECK_PICK) begin
        for (int t = 0; t < FV_TAGS; t++) begin
          `FV_INVARIANT(passed_q[t] < (FV_TAG_W + 1)'(FV_TAGS));
        end
      end
    end
  end


  // auxiliary invariants that make the retire and pick properties inductive
  pnf_sched_lun_t [1:0] lun;
  pnf_seq_op_t          op_held;
  pnf_seq_evt_t         evt_held;
  pnf_read_final_t      final_in;
  pnf_buf_event_t       notice_in;
  pnf_sched_staged_t    staged;
  pnf_sched_grant_t     grant;
  logic                 op_valid;
  logic                 op_waits;

  assign lun[0] = u_sched.lun_q[0];
  assign lun[1] = u_sched.lun_q[1];
  assign op_valid = u_sched.g_ch[0].u_chan.op_valid_q;
  assign op_waits = u_sched.g_ch[0].u_chan.op_waits_assign_q;
  assign op_held = u_sched.g_ch[0].u_chan.op_q;
  assign evt_held = u_sched.u_event.evt_q[0];
  assign final_in = u_sched.u_event.final_q;
  assign notice_in = u_sched.u_event.staged_q;
  assign staged = u_sched.staged_q[0];
  assign grant = u_sched.commit_grant_q;

  logic [FV_TAGS-1:0] at_commit;
  logic [FV_TAGS-1:0] at_op;
  logic [FV_TAGS-1:0] at_lun;
  logic [FV_TAGS-1:0] at_evt;
  logic [FV_TAGS-1:0] at_ev;
  logic [FV_TAGS-1:0] at_final;
  logic [FV_TAGS-1:0] at_ev_final;
  logic [FV_TAGS-1:0] at_retire;
  logic [FV_TAGS-1:0] at_staged;
  logic [FV_TAGS-1:0] at_assign;
  logic [FV_TAGS-1:0] owner_busy;
  logic [FV_TAGS-1:0] holding;
  logic [FV_TAGS-1:0] owner_early;

  logic [1:0][5:0] holders;
  logic [FV_TAGS-1:0] has_pred;
  logic [1:0][3:0][COUNT_W-1:0] expected_count;
  logic [1:0][3:0][COUNT_W-1:0] count_seen;

  for (genvar l = 0; l < 2; l++) begin : g_count_seen
    for (genvar g = 0; g < 4; g++) begin : g_group
      assign count_seen[l][g] = u_sched.u_table.g_count[l].g_group[g].count_q;
    end
  end

  always_comb begin
    expected_count = '0;
    has_pred = '0;
    for (int i = 0; i < FV_TAGS; i++) begin
      if (eligible[i]) begin
        expected_count[u_sched.entry_lun[i][0]][group_of(u_sched.entry_class[i])] += 1'b1;
      end
      for (int j = 0; j < FV_TAGS; j++) begin
        if (u_sched.entry_valid[j] && u_sched.u_table.has_next_q[j] && (u_sched.u_table.next_q[j] == TAG_W'(i))) begin
          has_pred[i] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      holders[b] = {staged.valid && (staged.buf_id == 1'(b)),
                    lun[0].own_valid && (lun[0].own_class == CLS_PROGRAM) && (lun[0].own_buf == 1'(b)),
                    lun[1].own_valid && (lun[1].own_class == CLS_PROGRAM) && (lun[1].own_buf == 1'(b)),
                    assign_valid && !assign_record.is_program && (assign_record.buf_id == 1'(b)),
                    release_owed_q[b] || (u_sched.release_valid_q && (u_sched.release_q.buf_id == 1'(b))),
                    u_sched.commit_valid_q && (grant.action != ACT_OTHER) && (grant.buf_id == 1'(b))};
    end
    for (int t = 0; t < FV_TAGS; t++) begin
      at_commit[t] = u_sched.commit_valid_q && (grant.tag == TAG_W'(t));
      at_op[t] = op_valid && (op_held.tag == TAG_W'(t));
      at_lun[t] = lun[env_lun_q[t]].own_valid && (lun[env_lun_q[t]].own_tag == TAG_W'(t));
      at_evt[t] = u_sched.u_event.evt_valid_q[0] && (evt_held.tag == TAG_W'(t));
      at_ev[t] = u_sched.ev_seq_q && (u_sched.ev_q.tag == TAG_W'(t));
      at_final[t] = u_sched.u_event.final_valid_q && (final_in.tag == TAG_W'(t));
      at_ev_final[t] = u_sched.ev_final_q && (u_sched.ev_final_tag_q == TAG_W'(t));
      at_retire[t] = retire && (retire_tag == TAG_W'(t));
      at_staged[t] = staged.valid && (staged.tag == TAG_W'(t));
      at_assign[t] = assign_valid && (assign_record.tag == TAG_W'(t));
      owner_busy[t] = lun[env_lun_q[t]].seq_busy;
      holding[t] = env_in_q[t] && (u_sched.entry_phase[t] == PH_RUNNING) && (env_class_q[t] == CLS_READ)
                 && !read_ended_q[t] && !(at_op[t] && op_waits);
      owner_early[t] = lun[env_lun_q[t]].final_early;
    end
  end

  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && CHECK_STATE) begin
      // nothing the environment never sends has left a trace
      for (int l = 2; l < LUNS_PER_CH; l++) begin
        `FV_INVARIANT(u_sched.lun_q[l] == '0);
      end
      for (int l = 0; l < 2; l++) begin
        `FV_INVARIANT(!lun[l].failed && !lun[l].resetting && !lun[l].reset_pending && !lun[l].park_valid);
        `FV_INVARIANT(!lun[l].retry_pending && !lun[l].own_retried && !lun[l].own_pair_valid);
        `FV_INVARIANT(!lun[l].pair_running && !lun[l].pair_final_early && !lun[l].pair_retry_pending);
        `FV_INVARIANT(!lun[l].half_ended);
        `FV_INVARIANT(!lun[l].own_valid || ((lun[l].own_tag < TAG_W'(FV_TAGS))
                                            && env_in_q[FV_TAG_W'(lun[l].own_tag)]
                                            && (env_lun_q[FV_TAG_W'(lun[l].own_tag)] == 1'(l))
                                            && (lun[l].own_class == env_class_q[FV_TAG_W'(lun[l].own_tag)])
                                            && (u_sched.entry_phase[lun[l].own_tag] == PH_RUNNING)));
        `FV_INVARIANT(lun[l].own_valid || (!lun[l].seq_busy && !lun[l].final_early));
        `FV_INVARIANT(!lun[l].final_early || (lun[l].seq_busy && (lun[l].own_class == CLS_READ)));
        `FV_INVARIANT(!lun[l].own_valid || (lun[l].own_class == CLS_READ) || lun[l].seq_busy);
        `FV_INVARIANT(lun[l].mate_hold == (lun[1-l].own_valid && lun[1-l].own_scope));
      end
      for (int e = 0; e < LUNS_PER_CH / 2; e++) begin
        `FV_INVARIANT(!u_sched.g_ch[0].u_chan.restore_q[e].valid && !u_sched.g_ch[0].u_chan.restore_q[e].busy);
      end
      `FV_INVARIANT(u_sched.recovery_q == '0);
      `FV_INVARIANT(u_sched.u_table.g_count[0].g_group[GRP_RESET].count_q == '0);
      `FV_INVARIANT(u_sched.u_table.g_count[1].g_group[GRP_RESET].count_q == '0);
      `FV_INVARIANT(u_sched.pick_action[0] inside {ACT_READ, ACT_STAGE, ACT_OTHER});
      `FV_INVARIANT(u_sched.pick_action[1] inside {ACT_READ, ACT_STAGE, ACT_OTHER});
      `FV_INVARIANT(!u_sched.retry_valid_q);
      `FV_INVARIANT(u_sched.u_event.running_q == settled_q);
      `FV_INVARIANT(settled_q || ((env_in_q == '0) && (env_running_q == '0) && (env_final_owed_q == '0)
                                  && (notice_owed_q == '0) && (release_owed_q == '0) && (done_q == '0)
                                  && !u_sched.u_event.evt_valid_q[0] && !u_sched.u_event.final_valid_q
                                  && !u_sched.u_event.staged_valid_q && !u_sched.ev_seq_q && !u_sched.ev_final_q
                                  && !u_sched.ev_staged_q && !u_sched.release_valid_q && !retire
                                  && !u_sched.u_pick.p1_valid_q && !u_sched.p2_valid_q && !u_sched.p3_valid_q
                                  && !u_sched.commit_valid_q && !op_valid && !assign_valid && !staged.valid
                                  && (u_sched.lun_q == '0)));
      `FV_INVARIANT(u_sched.suspend_wait_q == '0);
      `FV_INVARIANT(!u_sched.g_ch[0].u_chan.follow_valid_q);
      `FV_INVARIANT(!u_sched.assign_pair_valid_q);

      // one pick of the channel in flight, on LUN 0 or 1, with an action that matches its class
      `FV_INVARIANT($countones({u_sched.u_pick.p1_valid_q, u_sched.p2_valid_q, u_sched.p3_valid_q,
                                u_sched.commit_valid_q}) <= 1);
      `FV_INVARIANT(!u_sched.u_pick.p1_valid_q || ((u_sched.u_pick.p1_lun_q < 2)
                                                   && (u_sched.u_pick.p1_action_q inside {ACT_READ, ACT_STAGE,
                                                                                         ACT_OTHER})));
      `FV_INVARIANT(!u_sched.p2_valid_q || ((u_sched.p2_lun_q < 2)
                                            && (u_sched.u_pick.p2_action_q inside {ACT_READ, ACT_STAGE, ACT_OTHER})));
      `FV_INVARIANT(!u_sched.p3_valid_q || ((u_sched.p3_lun_q < 2) && (u_sched.p3_tag_q < TAG_W'(FV_TAGS))
                                            && (u_sched.p3_action_q inside {ACT_READ, ACT_STAGE, ACT_OTHER})
                                            && ((u_sched.p3_action_q == ACT_READ) == (u_sched.p3_class_q == CLS_READ))
                                            && ((u_sched.p3_action_q == ACT_STAGE)
                                                == (u_sched.p3_class_q == CLS_PROGRAM))));
      `FV_INVARIANT(!(u_sched.p3_valid_q && u_sched.entry_valid[u_sched.p3_tag_q])
                    || ((u_sched.p3_class_q == u_sched.entry_class[u_sched.p3_tag_q])
                        && (u_sched.entry_block[u_sched.p3_tag_q] == u_sched.p3_block_q)));
      for (int t = 0; t < FV_TAGS; t++) begin
        `FV_INVARIANT(!(u_sched.p2_valid_q && u_sched.query_match[t])
                      || (u_sched.entry_valid[t] && (u_sched.entry_phase[t] == PH_QUEUED)
                          && (u_sched.entry_lun[t] == GLUN_W'(u_sched.p2_lun_q))
                          && (group_of(u_sched.entry_class[t]) == ((u_sched.u_pick.p2_action_q == ACT_READ) ? GRP_READ
                              : (u_sched.u_pick.p2_action_q == ACT_STAGE) ? GRP_PROGRAM : GRP_OTHER))));
      end

      // the copy agrees with the state it was taken from unless a change was marked since
      if (u_sched.p3_valid_q && !u_sched.u_commit.copy_stale_q) begin
        `FV_INVARIANT(u_sched.u_commit.copy_q.free == u_sched.lun_free[u_sched.p3_lun_q]);
        `FV_INVARIANT(u_sched.u_commit.copy_q.read_ok == u_sched.lun_read_ok[u_sched.p3_lun_q]);
        `FV_INVARIANT(u_sched.u_commit.copy_q.stageable == u_sched.lun_stageable[u_sched.p3_lun_q]);
        `FV_INVARIANT(u_sched.u_commit.copy_q.scope_free == u_sched.lun_scope_free[u_sched.p3_lun_q]);
        `FV_INVARIANT(u_sched.u_commit.copy_q.buf_available == u_sched.buf_available[0]);
        `FV_INVARIANT(u_sched.u_commit.copy_q.buf_idle == u_sched.buf_idle[0]);
        `FV_INVARIANT(u_sched.u_commit.copy_q.first_free_buf == u_sched.first_free_buf[0]);
        `FV_INVARIANT(u_sched.u_commit.copy_q.new_read_buffer == u_sched.new_read_buffer[0]);
        `FV_INVARIANT(u_sched.u_commit.copy_q.staged_valid == staged.valid);
        `FV_INVARIANT(u_sched.u_commit.copy_q.ch_busy || !u_sched.ch_busy[0]);
        `FV_INVARIANT(!u_sched.u_commit.copy_q.suspend_ok && !u_sched.u_commit.copy_q.parked_read
                      && !u_sched.u_commit.copy_q.failed);
      end

      // commit register
      if (u_sched.commit_valid_q) begin
        `FV_INVARIANT((grant.tag < TAG_W'(FV_TAGS)) && env_in_q[FV_TAG_W'(grant.tag)]);
        `FV_INVARIANT(u_sched.commit_lun_q == 4'(env_lun_q[FV_TAG_W'(grant.tag)]));
        `FV_INVARIANT(grant.opclass == env_class_q[FV_TAG_W'(grant.tag)]);
        `FV_INVARIANT(!grant.pair_valid);
        `FV_INVARIANT(grant.action inside {ACT_READ, ACT_STAGE, ACT_OTHER});
        `FV_INVARIANT((grant.action == ACT_READ) == (grant.opclass == CLS_READ));
        `FV_INVARIANT((grant.action == ACT_STAGE) == (grant.opclass == CLS_PROGRAM));
        `FV_INVARIANT(u_sched.commit_op_q.tag == grant.tag);
        `FV_INVARIANT(u_sched.commit_op_q.entry == entry_of(grant.opclass));
        `FV_INVARIANT(u_sched.commit_op_q.lun == 4'(env_lun_q[FV_TAG_W'(grant.tag)]));
        `FV_INVARIANT(u_sched.commit_op_q.buf_id == grant.buf_id);
        `FV_INVARIANT(u_sched.entry_phase[grant.tag] == PH_QUEUED);
        `FV_INVARIANT(!u_sched.entry_marked[grant.tag] && !u_sched.sweep_candidates[grant.tag]);
        if (grant.action != ACT_STAGE) begin
          `FV_INVARIANT(!lun[env_lun_q[FV_TAG_W'(grant.tag)]].own_valid);
          `FV_INVARIANT(!op_valid);
        end else begin
          `FV_INVARIANT(!staged.valid);
        end
        if (grant.action != ACT_OTHER) begin
          `FV_INVARIANT(!u_sched.g_ch[0].u_chan.buf_busy_q[grant.buf_id]);
          `FV_INVARIANT(!assign_valid);
        end
      end

      // op register, assign register and staged record
      `FV_INVARIANT(!op_valid || ((op_held.tag < TAG_W'(FV_TAGS)) && env_in_q[FV_TAG_W'(op_held.tag)]
                                  && (op_held.entry == entry_of(env_class_q[FV_TAG_W'(op_held.tag)]))
                                  && (op_held.lun == 4'(env_lun_q[FV_TAG_W'(op_held.tag)]))
                                  && !op_held.pair_valid));
      `FV_INVARIANT(!op_waits || (op_valid && (op_held.entry == EP_READ)));
      `FV_INVARIANT(!assign_valid || ((assign_record.tag < TAG_W'(FV_TAGS)) && env_in_q[FV_TAG_W'(assign_record.tag)]
                                      && (assign_record.ch == '0)
                                      && (assign_record.is_program
                                          == (env_class_q[FV_TAG_W'(assign_record.tag)] == CLS_PROGRAM))
                                      && (env_class_q[FV_TAG_W'(assign_record.tag)] inside {CLS_READ, CLS_PROGRAM})
                                      && u_sched.g_ch[0].u_chan.buf_busy_q[assign_record.buf_id]));
      `FV_INVARIANT(!staged.valid || ((staged.tag < TAG_W'(FV_TAGS)) && env_in_q[FV_TAG_W'(staged.tag)]
                                      && (env_class_q[FV_TAG_W'(staged.tag)] == CLS_PROGRAM)
                                      && (staged.lun == 4'(env_lun_q[FV_TAG_W'(staged.tag)]))
                                      && !staged.pair_valid
                                      && (u_sched.entry_phase[staged.tag] == PH_STAGED)
                                      && u_sched.g_ch[0].u_chan.buf_busy_q[staged.buf_id]));
      `FV_INVARIANT(!(assign_valid && assign_record.is_program)
                    || (staged.valid && (staged.tag == assign_record.tag) && (staged.buf_id == assign_record.buf_id)));
      `FV_INVARIANT(!(assign_valid && !assign_record.is_program)
                    || (op_valid && (op_held.tag == assign_record.tag) && (op_held.buf_id == assign_record.buf_id)
                        && (lun[op_held.lun[0]].own_buf == assign_record.buf_id)));
      for (int b = 0; b < 2; b++) begin
        `FV_INVARIANT(!notice_owed_q[b] || (staged.valid && (staged.buf_id == 1'(b)) && !staged.ready
                                            && !u_sched.u_event.staged_valid_q && !u_sched.ev_staged_q));
      end
      `FV_INVARIANT(!u_sched.u_event.staged_valid_q || (staged.valid && (notice_in.buf_id == staged.buf_id)
                                                        && !staged.ready && !u_sched.ev_staged_q
                                                        && (notice_in.ch == '0)));
      `FV_INVARIANT(!u_sched.ev_staged_q || (staged.valid && (u_sched.ev_staged_buf_q == staged.buf_id)
                                             && !staged.ready && (u_sched.ev_ch_q == '0)));
      `FV_INVARIANT(!staged.valid
                    || ($countones({at_assign[FV_TAG_W'(staged.tag)], notice_owed_q[staged.buf_id],
                                    u_sched.u_event.staged_valid_q, u_sched.ev_staged_q}) == (staged.ready ? 0 : 1)));

      // every busy buffer has exactly one holder
      for (int b = 0; b < 2; b++) begin
        `FV_INVARIANT($countones(holders[b]) <= 1);
        `FV_INVARIANT(u_sched.g_ch[0].u_chan.buf_busy_q[b] == (holders[b][5:1] != '0));
        `FV_INVARIANT(!release_ok_q[b] || release_owed_q[b]);
        `FV_INVARIANT(!(release_owed_q[b] && u_sched.release_valid_q && (u_sched.release_q.buf_id == 1'(b))));
      end
      `FV_INVARIANT(!u_sched.release_valid_q || (u_sched.release_q.ch == '0));

      // event registers
      `FV_INVARIANT(!u_sched.u_event.evt_valid_q[0] || ((evt_held.tag < TAG_W'(FV_TAGS))
                                                         && (evt_held.lun == 4'(env_lun_q[FV_TAG_W'(evt_held.tag)]))
                                                         && (evt_held.entry == env_entry_q[FV_TAG_W'(evt_held.tag)])
                                                         && (evt_held.kind == ((env_class_q[FV_TAG_W'(evt_held.tag)]
                                                                                == CLS_READ) ? EVT_DOUT_DONE
                                                                                             : EVT_DONE))));
      `FV_INVARIANT(!u_sched.ev_seq_q || ((u_sched.ev_q.tag < TAG_W'(FV_TAGS))
                                          && (u_sched.ev_lun_q == 4'(env_lun_q[FV_TAG_W'(u_sched.ev_q.tag)]))
                                          && (u_sched.ev_ch_q == '0)
                                          && (u_sched.ev_q.entry == env_entry_q[FV_TAG_W'(u_sched.ev_q.tag)])
                                          && (u_sched.ev_q.kind == ((env_class_q[FV_TAG_W'(u_sched.ev_q.tag)] == CLS_READ)
                                                                    ? EVT_DOUT_DONE : EVT_DONE))));
      `FV_INVARIANT(!u_sched.u_event.final_valid_q || (final_in.tag < TAG_W'(FV_TAGS)));
      `FV_INVARIANT(!u_sched.ev_final_q || ((u_sched.ev_final_tag_q < TAG_W'(FV_TAGS))
                                            && (u_sched.ev_lun_q == 4'(env_lun_q[FV_TAG_W'(u_sched.ev_final_tag_q)]))));
      `FV_INVARIANT($countones({u_sched.ev_seq_q, u_sched.ev_final_q, u_sched.ev_staged_q}) <= 1);
      `FV_INVARIANT(!retire || (retire_tag < TAG_W'(FV_TAGS)));

      // chain links and eligible counts of the table
      for (int i = 0; i < FV_TAGS; i++) begin
        if (!u_sched.entry_valid[i]) begin
          `FV_INVARIANT(!u_sched.entry_head[i] && !u_sched.entry_marked[i] && !u_sched.u_table.tail_q[i]
                        && !u_sched.u_table.has_next_q[i]);
        end else begin
          `FV_INVARIANT(u_sched.entry_head[i] || (u_sched.entry_phase[i] == PH_QUEUED));
          `FV_INVARIANT(u_sched.u_table.tail_q[i] != u_sched.u_table.has_next_q[i]);
          `FV_INVARIANT(!u_sched.u_table.has_next_q[i]
                        || ((u_sched.u_table.next_q[i] < TAG_W'(FV_TAGS)) && (u_sched.u_table.next_q[i] != TAG_W'(i))
                            && u_sched.entry_valid[u_sched.u_table.next_q[i]]
                            && !u_sched.entry_head[u_sched.u_table.next_q[i]]
                            && (u_sched.entry_lun[u_sched.u_table.next_q[i]] == u_sched.entry_lun[i])
                            && (u_sched.entry_block[u_sched.u_table.next_q[i]] == u_sched.entry_block[i])));
          `FV_INVARIANT(u_sched.entry_head[i] || has_pred[i]);
          for (int j = 0; j < FV_TAGS; j++) begin
            `FV_INVARIANT(!((i != j) && u_sched.u_table.has_next_q[i] && u_sched.u_table.has_next_q[j])
                          || (u_sched.u_table.next_q[i] != u_sched.u_table.next_q[j]));
            `FV_INVARIANT(!((i != j) && u_sched.u_table.tail_q[i] && u_sched.u_table.tail_q[j]
                            && u_sched.entry_valid[j] && (u_sched.entry_lun[i] == u_sched.entry_lun[j]))
                          || (u_sched.entry_block[i] != u_sched.entry_block[j]));
          end
        end
      end
      for (int l = 0; l < 2; l++) begin
        for (int g = 0; g < 4; g++) begin
          `FV_INVARIANT(count_seen[l][g] == expected_count[l][g]);
        end
      end

      // where each tag is in its life
      for (int t = 0; t < FV_TAGS; t++) begin
        `FV_INVARIANT(u_sched.entry_valid[t] == env_in_q[t]);
        `FV_INVARIANT(done_q[t] || (retire_wait_q[t] == '0));
        `FV_INVARIANT(env_class_q[t] inside {CLS_READ, CLS_PROGRAM, CLS_ERASE, CLS_READ_ID, CLS_STATUS, CLS_FEATURE});
        `FV_INVARIANT(!(env_running_q[t] || at_evt[t] || at_ev[t]) || (env_entry_q[t] == entry_of(env_class_q[t])));
        if (env_in_q[t]) begin
          `FV_INVARIANT(u_sched.entry_lun[t] == GLUN_W'(env_lun_q[t]));
          `FV_INVARIANT(u_sched.entry_class[t] == env_class_q[t]);
          `FV_INVARIANT(u_sched.entry_phase[t] != PH_STAGING);
          `FV_INVARIANT(!u_sched.entry_marked[t] || (u_sched.entry_phase[t] != PH_RUNNING));
          `FV_INVARIANT(!u_sched.sweep_candidates[t] || (u_sched.entry_phase[t] == PH_QUEUED));
        end else begin
          `FV_INVARIANT(!at_commit[t] && !at_op[t] && !at_lun[t] && !at_evt[t] && !at_ev[t] && !at_final[t]);
          `FV_INVARIANT(!at_ev_final[t] && !at_staged[t] && !at_assign[t] && !done_q[t]);
          `FV_INVARIANT(!env_running_q[t] && !env_final_owed_q[t]);
          `FV_INVARIANT(!u_sched.sweep_candidates[t]);
        end
        if (env_in_q[t] && (u_sched.entry_phase[t] != PH_RUNNING)) begin
          `FV_INVARIANT(!at_op[t] && !at_lun[t] && !at_evt[t] && !at_ev[t] && !at_final[t] && !at_ev_final[t]);
          `FV_INVARIANT(!env_running_q[t] && !env_final_owed_q[t] && !done_q[t]);
          `FV_INVARIANT(!read_ended_q[t] && !read_final_q[t]);
          `FV_INVARIANT(!at_staged[t] || (u_sched.entry_phase[t] == PH_STAGED));
          `FV_INVARIANT((u_sched.entry_phase[t] != PH_STAGED) || at_staged[t] || at_retire[t]);
          `FV_INVARIANT(!at_assign[t] || (u_sched.entry_phase[t] == PH_STAGED));
        end
        if (env_in_q[t] && (u_sched.entry_phase[t] == PH_RUNNING)) begin
          `FV_INVARIANT(!at_commit[t] && !at_staged[t]);
          if (env_class_q[t] != CLS_READ) begin
            `FV_INVARIANT($countones({at_op[t], env_running_q[t], at_evt[t], at_ev[t], at_retire[t]}) == 1);
            `FV_INVARIANT(at_lun[t] == (at_op[t] || env_running_q[t] || at_evt[t] || at_ev[t]));
            `FV_INVARIANT(done_q[t] == (at_evt[t] || at_ev[t] || at_retire[t]));
            `FV_INVARIANT(!at_assign[t] && !env_final_owed_q[t] && !at_final[t] && !at_ev_final[t]);
            `FV_INVARIANT(!env_running_q[t] || (env_entry_q[t] == entry_of(env_class_q[t])));
          end else begin
            `FV_INVARIANT($countones({at_op[t], env_running_q[t], at_evt[t], at_ev[t]}) <= 1);
            `FV_INVARIANT($countones({at_op[t], env_final_owed_q[t], at_final[t], at_ev_final[t]}) <= 1);
            `FV_INVARIANT(read_ended_q[t] == !(at_op[t] || env_running_q[t]));
            `FV_INVARIANT(read_final_q[t] == !(at_op[t] || env_final_owed_q[t]));
            `FV_INVARIANT(!at_assign[t] || (at_op[t] && op_waits));
            `FV_INVARIANT(!(at_op[t] && op_waits) || at_assign[t]);
            `FV_INVARIANT(!env_running_q[t] || (env_entry_q[t] == EP_READ));
            if (holding[t]) begin
              `FV_INVARIANT(release_owed_q[env_buf_q[t]] && !release_ok_q[env_buf_q[t]]);
              `FV_INVARIANT(lun[env_lun_q[t]].own_buf == env_buf_q[t]);
            end
            for (int u = 0; u < FV_TAGS; u++) begin
              `FV_INVARIANT(!(holding[t] && holding[u] && (t != u)) || (env_buf_q[t] != env_buf_q[u]));
            end
            if (read_ended_q[t] && !at_evt[t] && !at_ev[t] && read_final_q[t] && !at_final[t] && !at_ev_final[t]) begin
              `FV_INVARIANT(at_retire[t] && !at_lun[t]);
            end else begin
              `FV_INVARIANT(at_lun[t] && !at_retire[t]);
              `FV_INVARIANT(owner_busy[t] == !(read_ended_q[t] && !at_evt[t] && !at_ev[t]));
              `FV_INVARIANT(owner_early[t] == (read_final_q[t] && !at_final[t] && !at_ev_final[t] && owner_busy[t]));
            end
            `FV_INVARIANT(!done_q[t] || (read_ended_q[t] && read_final_q[t]));
          end
        end
      end
    end
  end

  // clocks that an eligible head waits on a free LUN, CE mate and channel with no commit on its LUN, while
  // no event, record, release, mark or epoch change reaches the scheduler
  // A staged program that still waits for its data, and back-pressure from the completion unit, also stop
  // the count. Past the bypass limit a read waits for a queued program, which cannot stage until the staged
  // one has its data or, when marked, has been dropped through the completion register.
  logic               quiet;
  logic [FV_TAGS-1:0] pick_ready;
  logic [FV_TAGS-1:0][5:0] pick_wait_q;

  assign quiet = !evt_valid && !final_valid && !staged_valid && !release_valid && !offline && !abort
               && (epoch == u_sched.epoch_q[0]) && !u_sched.event_pending && !u_sched.release_valid_q && cmpl_ready;

  always_comb begin
    for (int t = 0; t < FV_TAGS; t++) begin
      pick_ready[t] = eligible[t] && u_sched.lun_free[env_lun_q[t]] && u_sched.lun_scope_free[env_lun_q[t]]
                    && !u_sched.ch_busy[0] && !u_sched.assign_valid_q && !(staged.valid && !staged.ready)
                    && ((env_class_q[t] != CLS_READ) || u_sched.buf_available[0])
                    && ((env_class_q[t] != CLS_PROGRAM) || (u_sched.buf_available[0] && !staged.valid));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_wait_q <= '0;
    end else begin
      for (int t = 0; t < FV_TAGS; t++) begin
        if (pick_ready[t] && quiet
            && !(u_sched.commit_valid_q && (u_sched.commit_lun_q == 4'(env_lun_q[t])))) begin
          pick_wait_q[t] <= pick_wait_q[t] + 1'b1;
        end else begin
          pick_wait_q[t] <= '0;
        end
      end
    end
  end

  // rotation distance from each LUN and group pointer, and from the tag after a pick in flight, to each tag
  function automatic logic [FV_TAG_W-1:0] distance(input logic [TAG_W-1:0] from, input int unsigned to);
    return FV_TAG_W'(to) - FV_TAG_W'(from);
  endfunction

  pnf_sched_group_e         p2_group;
  logic                     p2_found;
  logic [TAG_W-1:0]         p2_tag;
  logic [FV_TAGS-1:0]       p2_above;
  logic [TAG_W-1:0]         p2_pointer;

  assign p2_group = (u_sched.u_pick.p2_action_q == ACT_READ) ? GRP_READ
                  : (u_sched.u_pick.p2_action_q == ACT_STAGE) ? GRP_PROGRAM : GRP_OTHER;
  assign p2_found = u_sched.p2_valid_q && u_sched.u_pick.match_found;
  assign p2_tag = u_sched.u_pick.match_tag;
  assign p2_pointer = u_sched.u_pick.pointer_q[u_sched.p2_lun_q][p2_group];

  always_comb begin
    for (int i = 0; i < FV_TAGS; i++) begin
      p2_above[i] = (i == 0) ? (p2_pointer == '0) : (i == FV_TAGS - 1) ? 1'b1 : (TAG_W'(i) >= p2_pointer);
    end
  end

  always_ff @(posedge clk) begin
    // a bound below the checker's implies it, and is inductive at a smaller depth
    if (rst_n && CHECK_LIVE) begin
      for (int t = 0; t < FV_TAGS; t++) begin
        assert (pick_wait_q[t] < 6'(LIVE_CLOCKS));
      end
    end

    if (rst_n && CHECK_PICK) begin
      // rotation pointers stay inside the table, and the pick vector keeps the pointer it was found with
      for (int l = 0; l < 2; l++) begin
        for (int g = 0; g < 3; g++) begin
          `FV_INVARIANT(u_sched.u_pick.pointer_q[l][g] < TAG_W'(FV_TAGS));
        end
      end
      if (u_sched.p2_valid_q) begin
        for (int i = 0; i < FV_TAGS; i++) begin
          `FV_INVARIANT(u_sched.query_upper[i] == (u_sched.query_match[i] && p2_above[i]));
        end
      end

      // passes and the distance still to go never add up to a full turn
      for (int t = 0; t < FV_TAGS; t++) begin
        if (eligible[t]) begin
          `FV_INVARIANT(int'(passed_q[t])
                        + int'(distance(u_sched.u_pick.pointer_q[env_lun_q[t]][group_of(env_class_q[t])], t))
                        < FV_TAGS);
          if (u_sched.p2_valid_q && (u_sched.p2_lun_q == 4'(env_lun_q[t])) && (p2_group == group_of(env_class_q[t]))) begin
            `FV_INVARIANT(u_sched.query_match[t] || (passed_q[t] == '0));
          end
          if (p2_found && (p2_tag != TAG_W'(t)) && (u_sched.p2_lun_q == 4'(env_lun_q[t]))
              && (p2_group == group_of(env_class_q[t]))) begin
            `FV_INVARIANT(int'(passed_q[t]) + int'(distance(p2_tag + 1'b1, t)) < FV_TAGS - 1);
          end
          if (u_sched.p3_valid_q && (u_sched.p3_tag_q != TAG_W'(t)) && (u_sched.p3_lun_q == 4'(env_lun_q[t]))
              && (group_of(u_sched.p3_class_q) == group_of(env_class_q[t]))) begin
            `FV_INVARIANT(int'(passed_q[t]) + int'(distance(u_sched.p3_tag_q + 1'b1, t)) < FV_TAGS - 1);
          end
          if (u_sched.commit_valid_q && (grant.tag != TAG_W'(t)) && (u_sched.commit_lun_q == 4'(env_lun_q[t]))
              && (group_of(grant.opclass) == group_of(env_class_q[t]))) begin
            `FV_INVARIANT(int'(passed_q[t]) + int'(distance(grant.tag + 1'b1, t)) < FV_TAGS - 1);
          end
        end
      end
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (command && (sched_seq_op[0].entry == EP_READ));
      cover (command && (sched_seq_op[0].entry == EP_PROGRAM));
      cover (retire && (retire_tag < TAG_W'(FV_TAGS)) && u_sched.entry_marked[FV_TAG_W'(retire_tag)]);
      cover (passed_q[0] == (FV_TAG_W + 1)'(FV_TAGS - 1));
      cover (pick_wait_q[0] == 6'd3);
    end
  end

  logic unused;
  assign unused = ^{retry_ready, cmpl_done, lun_failed, bank_busy, sweep_busy};

endmodule

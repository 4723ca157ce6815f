module pnf_sched_wide_fv
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned FV_TAGS = 4,
  localparam int unsigned FV_TAG_W = $clog2(FV_TAGS),
  localparam int unsigned FV_CH = 1,
  localparam int unsigned RETIRE_CLOCKS = FV_CH + 4,
  localparam int unsigned FV_LUNS = FV_CH * LUNS_PER_CH
) (
  input logic clk,

  // intake
  input logic                fe_valid,
  input logic [FV_TAG_W-1:0] fe_tag,
  input pnf_opclass_e        fe_class,
  input logic                fe_lun,
  input logic                fe_block,
  input logic                fe_multi_plane,
  input logic [PAGE_W-1:0]   fe_page,

  // sequencer of channel 0: which op an event answers, and how
  input logic                seq_ready,
  input logic                evt_valid,
  input logic [2:0]          evt_source,
  input logic [FV_TAG_W-1:0] evt_tag,
  input logic                evt_lun,
  input pnf_seq_evt_e        evt_kind,
  input pnf_status_e         evt_status,

  // data mover
  input logic assign_ready,
  input logic staged_valid,
  input logic staged_buf,
  input logic staged_error,
  input logic release_valid,
  input logic release_buf,

  // read recovery
  input logic                      retry_valid,
  input logic [FV_TAG_W-1:0]       retry_tag,
  input logic                      retry_restore,
  input logic [RETRY_STEP_W-1:0]   retry_step,
  input logic [SLOTS_PER_PAGE-1:0] retry_mask,
  input logic                      final_valid,
  input logic [FV_TAG_W-1:0]       final_tag,

  input logic cmpl_ready,

  // configuration of channel 0 and its two LUNs
  input logic             [EPOCH_W-1:0] epoch,
  input pnf_entry_table_t [1:0]         entries_in,
  input logic                           offline,
  input logic                           abort,
  input pnf_lun_limits_t  [1:0]         limits,
  input logic             [1:0]         clear_failed
);

  localparam logic [2:0] SRC_COMMAND = 3'd0;
  localparam logic [2:0] SRC_SUSPEND = 3'd1;
  localparam logic [2:0] SRC_RESUME = 3'd2;
  localparam logic [2:0] SRC_LUN_RESET = 3'd3;
  localparam logic [2:0] SRC_RESTORE = 3'd4;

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
  pnf_retry_req_t                        retry_record;
  pnf_read_final_t                       final_record;
  logic                                  cmpl_valid;
  pnf_done_t                             cmpl_done;
  pnf_entry_table_t  [FV_CH-1:0][1:0]    entries;
  pnf_lun_limits_t   [FV_LUNS-1:0]       lun_limits;
  logic              [FV_LUNS-1:0]       lun_clear;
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
    fe_entry.multi_plane = fe_multi_plane;
    entries = '0;
    entries[0] = entries_in;
    lun_limits = '0;
    lun_limits[0] = limits[0];
    lun_limits[1] = limits[1];
    lun_clear = '0;
    lun_clear[1:0] = clear_failed;
  end

  // environment view: each tag, the ops that the sequencer holds, and each buffer
  logic [FV_TAGS-1:0]      env_in_q;
  logic [FV_TAGS-1:0]      env_lun_q;
  logic [FV_TAGS-1:0]      cmd_q;
  pnf_entry_e              cmd_entry_q [FV_TAGS];
  logic [FV_TAGS-1:0]      second_q;
  logic [FV_TAG_W-1:0]     first_tag_q [FV_TAGS];
  logic [FV_TAGS-1:0]      suspend_q;
  logic [FV_TAGS-1:0]      parked_q;
  logic [FV_TAGS-1:0]      resume_q;
  logic [1:0]              lun_reset_q;
  logic [TAG_W-1:0]        lun_reset_tag_q [2];
  logic [FV_TAGS-1:0]      final_owed_q;
  logic [FV_TAGS-1:0]      env_buf_q;
  logic [1:0]              notice_owed_q;
  logic [1:0]              release_owed_q;
  logic [1:0]              release_ok_q;
  logic [FV_TAGS-1:0]      decide_q;
  logic [FV_TAGS-1:0]      stepped_q;
  logic [FV_TAGS-1:0]      restore_asked_q;
  logic [1:0]              restore_run_q;
  logic [TAG_W-1:0]        restore_tag_q [2];
  logic                    resetting;

  logic [FV_TAGS-1:0] reset_cmd;

  always_comb begin
    for (int t = 0; t < FV_TAGS; t++) begin
      reset_cmd[t] = cmd_entry_q[t] == EP_RESET;
    end
  end

  assign resetting = (lun_reset_q != '0) || (|(cmd_q & reset_cmd));

  // the event that the chosen op sends
  always_comb begin
    seq_evt = '0;
    seq_evt[0].kind = evt_kind;
    seq_evt[0].status = evt_status;
    unique case (evt_source)
      SRC_COMMAND: begin
        seq_evt[0].tag = TAG_W'(evt_tag);
        seq_evt[0].lun = CLUN_W'(env_lun_q[evt_tag]);
        seq_evt[0].entry = cmd_entry_q[evt_tag];
      end
      SRC_SUSPEND: begin
        seq_evt[0].tag = TAG_W'(evt_tag);
        seq_evt[0].lun = CLUN_W'(env_lun_q[evt_tag]);
        seq_evt[0].entry = EP_SUSPEND;
      end
      SRC_RESUME: begin
        seq_evt[0].tag = TAG_W'(evt_tag);
        seq_evt[0].lun = CLUN_W'(env_lun_q[evt_tag]);
        seq_evt[0].entry = EP_RESUME;
      end
      SRC_RESTORE: begin
        seq_evt[0].tag = restore_tag_q[evt_lun];
        seq_evt[0].lun = CLUN_W'(evt_lun);
        seq_evt[0].entry = EP_RETRY_RESTORE;
      end
      default: begin
        seq_evt[0].tag = lun_reset_tag_q[evt_lun];
        seq_evt[0].lun = CLUN_W'(evt_lun);
        seq_evt[0].entry = EP_LUN_RESET;
      end
    endcase
    retry_record = '0;
    retry_record.tag = TAG_W'(retry_tag);
    retry_record.lun = CLUN_W'(env_lun_q[retry_tag]);
    retry_record.retry_step = retry_step;
    retry_record.slot_mask = retry_mask;
    retry_record.restore = retry_restore;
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
    .rrm_sched_retry_valid     (retry_valid),
    .sched_rrm_retry_ready     (retry_ready),
    .rrm_sched_retry           (retry_record),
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
    .cfg_lun_clear_failed      (lun_clear),
    .sched_cfg_lun_failed      (lun_failed),
    .sched_cfg_bank_busy       (bank_busy),
    .sched_cfg_sweep_busy      (sweep_busy)
  );

  // handshakes
  logic             intake;
  logic             dispatch;
  logic             command;
  logic             event_taken;
  logic             retry_taken;
  logic             final_taken;
  logic             assign_taken;
  logic             notice_taken;
  logic             release_taken;
  pnf_seq_op_t      op;
  logic             retire;
  logic [TAG_W-1:0] retire_tag;
  logic             terminal;

  assign intake = fe_valid && sched_fe_ready;
  assign dispatch = sched_seq_valid[0] && seq_ready;
  assign op = sched_seq_op[0];
  assign command = dispatch && (op.entry inside {EP_READ, EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_READ_STATUS,
                                                 EP_FEATURE, EP_RESET});
  assign event_taken = evt_valid && sched_seq_evt_ready[0];
  assign retry_taken = retry_valid && retry_ready;
  assign final_taken = final_valid && final_ready;
  assign assign_taken = assign_valid && assign_ready;
  assign notice_taken = staged_valid && staged_ready;
  assign release_taken = release_valid && release_ready;
  assign retire = u_sched.retire_valid;
  assign retire_tag = u_sched.retire_tag;
  assign terminal = evt_kind inside {EVT_DONE, EVT_DOUT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT};

  // environment model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_in_q <= '0;
      env_lun_q <= '0;
      cmd_q <= '0;
      second_q <= '0;
      suspend_q <= '0;
      parked_q <= '0;
      resume_q <= '0;
      lun_reset_q <= '0;
      final_owed_q <= '0;
      env_buf_q <= '0;
      notice_owed_q <= '0;
      release_owed_q <= '0;
      release_ok_q <= '0;
      decide_q <= '0;
      stepped_q <= '0;
      restore_asked_q <= '0;
      restore_run_q <= '0;
      for (int t = 0; t < FV_TAGS; t++) begin
        cmd_entry_q[t] <= EP_READ;
        first_tag_q[t] <= '0;
      end
      lun_reset_tag_q[0] <= '0;
      lun_reset_tag_q[1] <= '0;
      restore_tag_q[0] <= '0;
      restore_tag_q[1] <= '0;
    end else begin
      if (intake) begin
        env_in_q[fe_tag] <= 1'b1;
        env_lun_q[fe_tag] <= fe_lun;
        stepped_q[fe_tag] <= 1'b0;
        restore_asked_q[fe_tag] <= 1'b0;
      end
      if (retire && (retire_tag < TAG_W'(FV_TAGS))) begin
        env_in_q[FV_TAG_W'(retire_tag)] <= 1'b0;
      end

      // ops taken by the sequencer
      if (command) begin
        cmd_q[FV_TAG_W'(op.tag)] <= 1'b1;
        cmd_entry_q[FV_TAG_W'(op.tag)] <= op.entry;
        final_owed_q[FV_TAG_W'(op.tag)] <= op.entry == EP_READ;
        if (op.pair_valid) begin
          cmd_q[FV_TAG_W'(op.pair_tag)] <= 1'b1;
          cmd_entry_q[FV_TAG_W'(op.pair_tag)] <= op.entry;
          final_owed_q[FV_TAG_W'(op.pair_tag)] <= op.entry == EP_READ;
          second_q[FV_TAG_W'(op.pair_tag)] <= 1'b1;
          first_tag_q[FV_TAG_W'(op.pair_tag)] <= FV_TAG_W'(op.tag);
        end
      end
      if (dispatch && (op.entry == EP_SUSPEND)) begin
        suspend_q[FV_TAG_W'(op.tag)] <= 1'b1;
      end
      if (dispatch && (op.entry == EP_RESUME)) begin
        resume_q[FV_TAG_W'(op.tag)] <= 1'b1;
      end
      if (dispatch && (op.entry == EP_LUN_RESET)) begin
        lun_reset_q[op.lun[0]] <= 1'b1;
        lun_reset_tag_q[op.lun[0]] <= op.tag;
      end
      if (dispatch && (op.entry == EP_RETRY_READ)) begin
        cmd_q[FV_TAG_W'(op.tag)] <= 1'b1;
        cmd_entry_q[FV_TAG_W'(op.tag)] <= EP_RETRY_READ;
      end
      if (dispatch && (op.entry == EP_RETRY_RESTORE)) begin
        restore_run_q[op.lun[0]] <= 1'b1;
        restore_tag_q[op.lun[0]] <= op.tag;
      end

      // recovery decides after each data-out, by a retry step, a restore or the final record
      if (retry_taken) begin
        decide_q[retry_tag] <= 1'b0;
        stepped_q[retry_tag] <= 1'b1;
        if (retry_restore) begin
          restore_asked_q[retry_tag] <= 1'b1;
        end
      end

      // events
      if (event_taken) begin
        unique case (evt_source)
          SRC_COMMAND: begin
            cmd_q[evt_tag] <= 1'b0;
            second_q[evt_tag] <= 1'b0;
            parked_q[evt_tag] <= 1'b0;
            if (cmd_entry_q[evt_tag] == EP_READ) begin
              release_ok_q[env_buf_q[evt_tag]] <= 1'b1;
            end
            if ((cmd_entry_q[evt_tag] inside {EP_READ, EP_RETRY_READ}) && (evt_kind == EVT_DOUT_DONE)
                && final_owed_q[evt_tag]) begin
              decide_q[evt_tag] <= 1'b1;
            end
          end
          SRC_RESTORE: begin
            restore_run_q[evt_lun] <= 1'b0;
          end
          SRC_SUSPEND: begin
            suspend_q[evt_tag] <= 1'b0;
            if (evt_kind == EVT_SUSPENDED) begin
              parked_q[evt_tag] <= 1'b1;
            end
          end
          SRC_RESUME: begin
            resume_q[evt_tag] <= 1'b0;
            if (evt_kind == EVT_RESUMED) begin
              parked_q[evt_tag] <= 1'b0;
            end
          end
          default: begin
            lun_reset_q[evt_lun] <= 1'b0;
          end
        endcase
      end
      if (final_taken) begin
        final_owed_q[final_tag] <= 1'b0;
        decide_q[final_tag] <= 1'b0;
      end

      // buffers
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
      assume (!fe_valid || (!env_in_q[fe_tag] && !cmd_q[fe_tag] && !suspend_q[fe_tag] && !resume_q[fe_tag]
                            && !parked_q[fe_tag] && !final_owed_q[fe_tag] && !decide_q[fe_tag]));
      assume (fe_class inside {CLS_READ, CLS_PROGRAM, CLS_ERASE, CLS_READ_ID, CLS_STATUS, CLS_FEATURE, CLS_RESET});

      // a command ends with its own kind of terminal event, or is stopped while a reset runs, and the
      // second half of a pair ends after the first; a parked op only ends by a reset
      if (evt_valid && (evt_source == SRC_COMMAND)) begin
        assume (cmd_q[evt_tag] && !(second_q[evt_tag] && cmd_q[first_tag_q[evt_tag]]));
        assume (terminal && (evt_kind != EVT_DOUT_DONE || (cmd_entry_q[evt_tag] inside {EP_READ, EP_RETRY_READ}))
                && (evt_kind != EVT_DONE || !(cmd_entry_q[evt_tag] inside {EP_READ, EP_RETRY_READ}))
                && (evt_kind != EVT_RESET_ABORT || (resetting && !reset_cmd[evt_tag])));
        assume (!parked_q[evt_tag] || (evt_kind == EVT_RESET_ABORT));
      end
      if (evt_valid && (evt_source == SRC_SUSPEND)) begin
        assume (suspend_q[evt_tag] && (evt_kind inside {EVT_SUSPENDED, EVT_NOT_SUSPENDED, EVT_TIMEOUT}));
      end
      if (evt_valid && (evt_source == SRC_RESUME)) begin
        assume (resume_q[evt_tag] && (evt_kind inside {EVT_RESUMED, EVT_TIMEOUT}));
      end
      if (evt_valid && (evt_source == SRC_LUN_RESET)) begin
        assume (lun_reset_q[evt_lun] && (evt_kind inside {EVT_DONE, EVT_TIMEOUT}));
      end
      if (evt_valid && (evt_source == SRC_RESTORE)) begin
        assume (restore_run_q[evt_lun] && ((evt_kind inside {EVT_DONE, EVT_TIMEOUT})
                                           || ((evt_kind == EVT_RESET_ABORT) && resetting)));
      end
      assume (evt_source <= SRC_RESTORE);

      // a retry step or restore answers a data-out, and after a retry step the final waits for the restore
      assume (!retry_valid || (decide_q[retry_tag] && (!retry_restore || stepped_q[retry_tag])));
      assume (!final_valid || (final_owed_q[final_tag] && (!stepped_q[final_tag] || restore_asked_q[final_tag])));
      assume (!staged_valid || notice_owed_q[staged_buf]);
      assume (!release_valid || (release_owed_q[release_buf] && release_ok_q[release_buf]));
    end
  end

  // property state per tag
  logic [FV_TAGS-1:0]             committed_q;
  logic [FV_TAGS-1:0]             dispatched_q;
  logic [FV_TAGS-1:0][2:0]        outstanding_q;
  logic [FV_TAGS-1:0]             final_seen_q;
  logic [FV_TAGS-1:0]             owed_q;
  logic [FV_TAGS-1:0][3:0]        retire_wait_q;
  logic [FV_TAGS-1:0][FV_TAG_W:0] passed_q;
  logic [FV_TAGS-1:0]             eligible;
  logic [FV_TAGS-1:0]             ended;
  logic [FV_TAGS-1:0][2:0]        outstanding;
  logic                           read_op;
  logic                           read_event;

  assign read_op = dispatch && (op.entry inside {EP_READ, EP_RETRY_READ, EP_RETRY_RESTORE});
  assign read_event = event_taken && (seq_evt[0].entry inside {EP_READ, EP_RETRY_READ, EP_RETRY_RESTORE})
                    && (((seq_evt[0].entry == EP_RETRY_RESTORE) && (evt_kind == EVT_DONE))
                        || (evt_kind inside {EVT_DOUT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT}));

  // a command ends at its terminal event, and a read at its final record once none of its steps, restore
  // or retry requests is left
  always_comb begin
    for (int t = 0; t < FV_TAGS; t++) begin
      eligible[t] = u_sched.entry_valid[t] && u_sched.entry_head[t] && !u_sched.entry_marked[t]
                  && (u_sched.entry_phase[t] == PH_QUEUED);
      ended[t] = (event_taken && (seq_evt[0].tag == TAG_W'(t))
                  && (seq_evt[0].entry inside {EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_READ_STATUS, EP_FEATURE,
                                               EP_RESET})
                  && (evt_kind inside {EVT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT}))
               || (final_seen_q[t] && (outstanding_q[t] == '0));

      // read steps and restores of the tag in the sequencer, and its retry requests not yet sent
      outstanding[t] = outstanding_q[t];
      if (read_op && (op.entry == EP_READ)
          && ((op.tag == TAG_W'(t)) || (op.pair_valid && (op.pair_tag == TAG_W'(t))))) begin
        outstanding[t] = outstanding[t] + 3'd1;
      end
      if (read_event && (seq_evt[0].tag == TAG_W'(t)) && (outstanding[t] != '0)) begin
        outstanding[t] = outstanding[t] - 3'd1;
      end
      if (retry_taken && (retry_tag == FV_TAG_W'(t))) begin
        outstanding[t] = outstanding[t] + 3'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
      dispatched_q <= '0;
      outstanding_q <= '0;
      final_seen_q <= '0;
      owed_q <= '0;
      retire_wait_q <= '0;
      passed_q <= '0;
    end else begin
      for (int t = 0; t < FV_TAGS; t++) begin
        if (intake && (fe_tag == FV_TAG_W'(t))) begin
          committed_q[t] <= 1'b0;
          dispatched_q[t] <= 1'b0;
          final_seen_q[t] <= 1'b0;
        end
        if (final_taken && (final_tag == FV_TAG_W'(t))) begin
          final_seen_q[t] <= 1'b1;
        end

        outstanding_q[t] <= (intake && (fe_tag == FV_TAG_W'(t))) ? '0 : outstanding[t];

        // clocks from the end to the retire
        if (retire && (retire_tag == TAG_W'(t))) begin
          owed_q[t] <= 1'b0;
          retire_wait_q[t] <= '0;
        end else if (owed_q[t]) begin
          retire_wait_q[t] <= retire_wait_q[t] + 1'b1;
        end else if (ended[t] && env_in_q[t]) begin
          owed_q[t] <= 1'b1;
        end

        // commits of other entries of the LUN and group while the entry stays eligible
        if (!eligible[t]) begin
          passed_q[t] <= '0;
        end else if (u_sched.take_valid && u_sched.set_valid && (u_sched.set_tag != TAG_W'(t))
                     && (u_sched.take_lun == u_sched.entry_lun[t])
                     && (u_sched.take_group == group_of(u_sched.entry_class[t]))) begin
          passed_q[t] <= passed_q[t] + 1'b1;
        end
        if ((u_sched.set_valid && (u_sched.set_tag == TAG_W'(t)) && (u_sched.set_phase == PH_RUNNING))
            || (u_sched.pair_set_valid && (u_sched.pair_set_tag == TAG_W'(t))
                && (u_sched.pair_set_phase == PH_RUNNING))
            || (u_sched.run_valid && (u_sched.run_tag == TAG_W'(t)))
            || (u_sched.run_pair_valid && (u_sched.run_pair_tag == TAG_W'(t)))) begin
          committed_q[t] <= 1'b1;
        end
        if (command && ((op.tag == TAG_W'(t)) || (op.pair_valid && (op.pair_tag == TAG_W'(t))))) begin
          dispatched_q[t] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a command goes to the sequencer once, and only after its commit
      assert (!command || ((op.tag < TAG_W'(FV_TAGS)) && committed_q[FV_TAG_W'(op.tag)]
                           && !dispatched_q[FV_TAG_W'(op.tag)]));
      assert (!(command && op.pair_valid) || ((op.pair_tag < TAG_W'(FV_TAGS))
                                              && committed_q[FV_TAG_W'(op.pair_tag)]
                                              && !dispatched_q[FV_TAG_W'(op.pair_tag)]));
      for (int t = 0; t < FV_TAGS; t++) begin
        assert (!(retire && (retire_tag == TAG_W'(t)) && committed_q[t]) || dispatched_q[t]);
      end

      // an accepted tag retires once, and soon after its end
      assert (!retire || ((retire_tag < TAG_W'(FV_TAGS)) && env_in_q[FV_TAG_W'(retire_tag)]));
      for (int t = 0; t < FV_TAGS; t++) begin
        assert (retire_wait_q[t] < 4'(RETIRE_CLOCKS));
      end

      // a head that stays eligible is passed over by at most one commit of every other tag
      for (int t = 0; t < FV_TAGS; t++) begin
        assert (passed_q[t] < (FV_TAG_W + 1)'(FV_TAGS));
      end
    end
  end

  // reachability of the widened paths
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (event_taken && (evt_source == SRC_SUSPEND) && (evt_kind == EVT_SUSPENDED));
      cover (command && op.pair_valid);
      cover (event_taken && (evt_kind == EVT_TIMEOUT));
      cover (event_taken && (evt_kind == EVT_RESET_ABORT));
      cover (dispatch && (op.entry == EP_LUN_RESET));
      cover (dispatch && (op.entry == EP_RETRY_READ));
      cover (event_taken && (evt_source == SRC_RESTORE) && (evt_kind == EVT_DONE));
    end
  end

  logic unused;
  assign unused = ^{retry_ready, cmpl_valid, cmpl_done, lun_failed, bank_busy, sweep_busy, notice_taken};

endmodule

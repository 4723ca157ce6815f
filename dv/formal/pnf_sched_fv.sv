module pnf_sched_fv
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned FV_TAGS = 4,
  parameter bit CHECK_DISPATCH = 1'b1,
  parameter bit CHECK_RETIRE = 1'b1,
  parameter bit CHECK_PICK = 1'b1,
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
          assert (passed_q[t] < (FV_TAG_W + 1)'(FV_TAGS));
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
    end
  end

  logic unused;
  assign unused = ^{retry_ready, cmpl_done, lun_failed, bank_busy, sweep_busy};

endmodule

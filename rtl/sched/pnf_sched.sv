module pnf_sched
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  parameter int unsigned NUM_CE = RING_NUM_CE,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input  logic clk,
  input  logic rst_n,

  // intake
  input  logic             fe_sched_valid,
  output logic             sched_fe_ready,
  input  pnf_sched_entry_t fe_sched_entry,

  // ops to the channel sequencers
  output logic        [NUM_CH-1:0] sched_seq_valid,
  input  logic        [NUM_CH-1:0] seq_sched_ready,
  output pnf_seq_op_t [NUM_CH-1:0] sched_seq_op,
  input  logic        [NUM_CH-1:0] seq_sched_init_done,

  // sequencer events
  input  logic         [NUM_CH-1:0] seq_sched_evt_valid,
  output logic         [NUM_CH-1:0] sched_seq_evt_ready,
  input  pnf_seq_evt_t [NUM_CH-1:0] seq_sched_evt,

  // page buffers
  output logic            sched_dmover_assign_valid,
  input  logic            dmover_sched_assign_ready,
  output pnf_buf_assign_t sched_dmover_assign,
  input  logic            dmover_sched_staged_valid,
  output logic            sched_dmover_staged_ready,
  input  pnf_buf_event_t  dmover_sched_staged,
  input  logic            dmover_sched_release_valid,
  output logic            sched_dmover_release_ready,
  input  pnf_buf_event_t  dmover_sched_release,

  // read recovery
  input  logic            rrm_sched_retry_valid,
  output logic            sched_rrm_retry_ready,
  input  pnf_retry_req_t  rrm_sched_retry,
  input  logic            rrm_sched_final_valid,
  output logic            sched_rrm_final_ready,
  input  pnf_read_final_t rrm_sched_final,

  // swept entries
  output logic      sched_cmpl_valid,
  input  logic      cmpl_sched_ready,
  output pnf_done_t sched_cmpl_done,

  // configuration
  input  logic             [NUM_CH-1:0][EPOCH_W-1:0] cfg_ch_epoch,
  input  pnf_entry_table_t [NUM_CH-1:0][1:0]         cfg_ch_entries,
  input  logic             [NUM_CH-1:0]              cfg_ch_offline,
  input  logic             [NUM_CH-1:0]              cfg_ch_abort,
  input  pnf_lun_limits_t  [NUM_LUNS-1:0]            cfg_lun_limits,
  input  logic             [NUM_LUNS-1:0]            cfg_lun_clear_failed,
  output logic             [NUM_LUNS-1:0]            sched_cfg_lun_failed,
  output logic             [NUM_CH-1:0][1:0]         sched_cfg_bank_busy,
  output logic             [NUM_CH-1:0]              sched_cfg_sweep_busy
);

  localparam int unsigned LUN_IDX_W = $clog2(NUM_LUNS);
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAGS);
  localparam int unsigned CH_SHIFT = $clog2(LUNS_PER_CH);
  localparam int unsigned CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // the zero bit keeps the shift inside its operand when there is one channel
  function automatic logic [CH_IDX_W-1:0] channel_of(input logic [LUN_IDX_W-1:0] lun);
    return CH_IDX_W'({1'b0, lun} >> CH_SHIFT);
  endfunction

  logic [NUM_CH-1:0] mark_ch;

  assign mark_ch = cfg_ch_abort | cfg_ch_offline;

  // table
  logic                                retire_valid;
  logic              [TAG_W-1:0]       retire_tag;
  logic                                set_valid;
  logic              [TAG_W-1:0]       set_tag;
  pnf_sched_phase_e                    set_phase;
  logic                                set_bank;
  logic                                query_valid;
  logic              [GLUN_W-1:0]      query_lun;
  logic              [3:0]             query_groups;
  logic              [TAG_W-1:0]       query_pointer;
  logic              [NUM_TAGS-1:0]    query_match;
  logic              [NUM_TAGS-1:0]    query_upper;
  logic [1:0]        [NUM_TAGS-1:0]    query_pair;
  logic                                pair_set_valid;
  logic              [TAG_W-1:0]       pair_set_tag;
  pnf_sched_phase_e                    pair_set_phase;
  logic                                take_valid;
  logic                                take_pair;
  logic              [GLUN_W-1:0]      take_lun;
  pnf_sched_group_e                    take_group;
  logic                                run_valid;
  logic              [TAG_W-1:0]       run_tag;
  logic                                run_pair_valid;
  logic              [TAG_W-1:0]       run_pair_tag;
  logic              [NUM_TAGS-1:0]    entry_multi_plane;
  logic              [NUM_TAGS-1:0]    entry_valid;
  logic              [NUM_TAGS-1:0]    entry_head;
  logic              [NUM_TAGS-1:0]    entry_marked;
  logic              [NUM_TAGS-1:0]    entry_counted;
  logic              [NUM_TAGS-1:0]    entry_bank;
  pnf_sched_phase_e  [NUM_TAGS-1:0]    entry_phase;
  pnf_opclass_e      [NUM_TAGS-1:0]    entry_class;
  logic [NUM_TAGS-1:0][GLUN_W-1:0]     entry_lun;
  logic [NUM_TAGS-1:0][BLOCK_W-1:0]    entry_block;
  logic [NUM_LUNS-1:0][3:0]            lun_has_work;
  logic              [NUM_TAGS-1:0]    sweep_candidates;
  logic                                enq_valid;
  logic                                event_pending;

  // Intake stays closed while a retire waits, so a returning tag always finds its entry free. A final
  // record held by a LUN until its read's last event counts as a waiting retire, because the completion
  // unit may already have returned that tag.
  logic final_held;

  assign sched_fe_ready = ~event_pending & ~final_held & ~retire_valid;
  assign enq_valid = fe_sched_valid & sched_fe_ready;

  pnf_sched_table #(
    .NUM_CH  (NUM_CH),
    .NUM_TAGS(NUM_TAGS)
  ) u_table (
    .clk             (clk),
    .rst_n           (rst_n),
    .enq_valid       (enq_valid),
    .enq_entry       (fe_sched_entry),
    .retire_valid    (retire_valid),
    .retire_tag      (retire_tag),
    .set_valid       (set_valid),
    .set_tag         (set_tag),
    .set_phase       (set_phase),
    .set_bank        (set_bank),
    .pair_set_valid  (pair_set_valid),
    .pair_set_tag    (pair_set_tag),
    .pair_set_phase  (pair_set_phase),
    .take_valid      (take_valid),
    .take_pair       (take_pair),
    .take_lun        (take_lun),
    .take_group      (take_group),
    .run_valid       (run_valid),
    .run_tag         (run_tag),
    .run_pair_valid  (run_pair_valid),
    .run_pair_tag    (run_pair_tag),
    .mark_ch         (mark_ch),
    .query_valid     (query_valid),
    .query_lun       (query_lun),
    .query_groups    (query_groups),
    .query_pointer   (query_pointer),
    .query_match     (query_match),
    .query_upper     (query_upper),
    .query_pair      (query_pair),
    .entry_valid     (entry_valid),
    .entry_head      (entry_head),
    .entry_marked    (entry_marked),
    .entry_counted   (entry_counted),
    .entry_bank      (entry_bank),
    .entry_multi_plane(entry_multi_plane),
    .entry_phase     (entry_phase),
    .entry_class     (entry_class),
    .entry_lun       (entry_lun),
    .entry_block     (entry_block),
    .lun_has_work    (lun_has_work),
    .sweep_candidates(sweep_candidates),
    .sweep_busy      (sched_cfg_sweep_busy)
  );

  // payload memory
  pnf_sched_payload_t enq_payload;
  pnf_sched_payload_t pick_payload;
  logic               payload_re;
  logic [TAG_W-1:0]   payload_raddr;
  pnf_sched_partner_t enq_partner;
  pnf_sched_partner_t [1:0] partner_payload;
  logic [1:0]         partner_re;
  logic [1:0][TAG_W-1:0] partner_raddr;

  assign enq_payload = '{
    page: fe_sched_entry.page,
    t_level: fe_sched_entry.t_level,
    scramble: fe_sched_entry.scramble,
    feat_addr: fe_sched_entry.feat_addr,
    feat_param: fe_sched_entry.feat_param
  };

  pnf_ram_1r1w #(
    .DEPTH(NUM_TAGS),
    .WIDTH($bits(pnf_sched_payload_t))
  ) u_payload (
    .clk      (clk),
    .ram_we   (enq_valid),
    .ram_waddr(fe_sched_entry.tag[TAG_IDX_W-1:0]),
    .ram_wdata(enq_payload),
    .ram_re   (payload_re),
    .ram_raddr(payload_raddr[TAG_IDX_W-1:0]),
    .ram_rdata(pick_payload)
  );

  // partner fields, one copy per plane so that both candidates are read in P2
  assign enq_partner = '{
    page: fe_sched_entry.page,
    t_level: fe_sched_entry.t_level,
    scramble: fe_sched_entry.scramble
  };

  for (genvar p = 0; p < 2; p++) begin : g_partner
    pnf_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(pnf_sched_partner_t))
    ) u_partner (
      .clk      (clk),
      .ram_we   (enq_valid),
      .ram_waddr(fe_sched_entry.tag[TAG_IDX_W-1:0]),
      .ram_wdata(enq_partner),
      .ram_re   (partner_re[p]),
      .ram_raddr(partner_raddr[p][TAG_IDX_W-1:0]),
      .ram_rdata(partner_payload[p])
    );
  end

  // event stage
  logic                 cmpl_valid_q;
  logic                 retire_cmpl_q;
  logic                 staged_entering;
  logic                 ev_seq_q;
  logic                 ev_final_q;
  logic                 ev_staged_q;
  logic [CH_W-1:0]      ev_ch_q;
  logic [LUN_IDX_W-1:0] ev_lun_q;
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_seq_evt_t         ev_q;
  pnf_retry_req_t       retry_q;
  pnf_buf_event_t       release_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAG_W-1:0]     ev_final_tag_q;
  logic                 ev_staged_error_q;
  logic                 ev_staged_buf_q;
  logic                 retry_valid_q;
  logic                 release_valid_q;

  pnf_sched_event #(
    .NUM_CH  (NUM_CH),
    .NUM_TAGS(NUM_TAGS)
  ) u_event (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .seq_sched_evt_valid       (seq_sched_evt_valid),
    .sched_seq_evt_ready       (sched_seq_evt_ready),
    .seq_sched_evt             (seq_sched_evt),
    .rrm_sched_final_valid     (rrm_sched_final_valid),
    .sched_rrm_final_ready     (sched_rrm_final_ready),
    .rrm_sched_final           (rrm_sched_final),
    .rrm_sched_retry_valid     (rrm_sched_retry_valid),
    .sched_rrm_retry_ready     (sched_rrm_retry_ready),
    .rrm_sched_retry           (rrm_sched_retry),
    .dmover_sched_staged_valid (dmover_sched_staged_valid),
    .sched_dmover_staged_ready (sched_dmover_staged_ready),
    .dmover_sched_staged       (dmover_sched_staged),
    .dmover_sched_release_valid(dmover_sched_release_valid),
    .sched_dmover_release_ready(sched_dmover_release_ready),
    .dmover_sched_release      (dmover_sched_release),
    .entry_lun                 (entry_lun),
    .cmpl_busy                 (cmpl_valid_q | retire_cmpl_q),
    .pending                   (event_pending),
    .staged_entering           (staged_entering),
    .ev_seq_q                  (ev_seq_q),
    .ev_final_q                (ev_final_q),
    .ev_staged_q               (ev_staged_q),
    .ev_ch_q                   (ev_ch_q),
    .ev_lun_q                  (ev_lun_q),
    .ev_q                      (ev_q),
    .ev_final_tag_q            (ev_final_tag_q),
    .ev_staged_error_q         (ev_staged_error_q),
    .ev_staged_buf_q           (ev_staged_buf_q),
    .retry_valid_q             (retry_valid_q),
    .retry_q                   (retry_q),
    .release_valid_q           (release_valid_q),
    .release_q                 (release_q)
  );

  // pick pipeline
  logic              [NUM_LUNS-1:0] pick_request;
  pnf_sched_action_e [NUM_LUNS-1:0] pick_action;
  logic              [NUM_CH-1:0]   ch_ready;
  logic                             commit_ok;
  logic                             commit_valid_q;
  logic              [LUN_IDX_W-1:0] commit_lun_q;
  pnf_sched_commit_t                commit_q;
  logic                             p2_valid_q;
  logic              [LUN_IDX_W-1:0] p2_lun_q;
  logic                             p3_valid_q;
  logic              [LUN_IDX_W-1:0] p3_lun_q;
  pnf_sched_action_e                p3_action_q;
  logic              [TAG_W-1:0]    p3_tag_q;
  pnf_opclass_e                     p3_class_q;
  logic              [BLOCK_W-1:0]  p3_block_q;
  logic              [1:0]          p3_pair_found_q;
  logic [1:0]        [TAG_W-1:0]    p3_pair_tag_q;

  pnf_sched_pick #(
    .NUM_CH  (NUM_CH),
    .NUM_TAGS(NUM_TAGS)
  ) u_pick (
    .clk          (clk),
    .rst_n        (rst_n),
    .pick_request (pick_request),
    .pick_action  (pick_action),
    .ch_ready     (ch_ready),
    .commit_valid_q(commit_valid_q),
    .commit_lun_q (commit_lun_q),
    .commit_action_q(commit_q.grant.action),
    .commit_tag_q (commit_q.grant.tag),
    .query_valid  (query_valid),
    .query_lun    (query_lun),
    .query_groups (query_groups),
    .query_pointer(query_pointer),
    .query_match  (query_match),
    .query_upper  (query_upper),
    .query_pair   (query_pair),
    .payload_re   (payload_re),
    .payload_raddr(payload_raddr),
    .partner_re   (partner_re),
    .partner_raddr(partner_raddr),
    .entry_class  (entry_class),
    .entry_block  (entry_block),
    .p2_valid_q   (p2_valid_q),
    .p2_lun_q     (p2_lun_q),
    .p3_valid_q   (p3_valid_q),
    .p3_lun_q     (p3_lun_q),
    .p3_action_q  (p3_action_q),
    .p3_tag_q     (p3_tag_q),
    .p3_class_q   (p3_class_q),
    .p3_block_q   (p3_block_q),
    .p3_pair_found_q(p3_pair_found_q),
    .p3_pair_tag_q(p3_pair_tag_q)
  );

  // channel view
  logic              [NUM_CH-1:0] ch_busy;
  logic              [NUM_CH-1:0] buf_available;
  logic              [NUM_CH-1:0] buf_idle;
  logic              [NUM_CH-1:0] first_free_buf;
  logic              [NUM_CH-1:0] suspend_wait_q;
  logic              [NUM_CH-1:0] new_read_buffer;
  pnf_sched_staged_t [NUM_CH-1:0] staged_q;
  logic              [NUM_CH-1:0] staged_scope;
  logic              [NUM_CH-1:0] staged_drop;
  logic              [NUM_CH-1:0] staged_want;
  logic              [NUM_CH-1:0] direct_valid;
  pnf_sched_direct_e [NUM_CH-1:0] direct_kind;
  logic [NUM_CH-1:0][CLUN_W-1:0]  direct_clun;
  logic              [NUM_CH-1:0] direct_scope;
  logic [NUM_CH-1:0][EPOCH_W-1:0] direct_epoch;
  logic              [NUM_CH-1:0][1:0] suspend_ok;
  logic                           assign_valid_q;
  logic                           assign_busy;
  pnf_buf_assign_t                assign_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      ch_ready[c] = seq_sched_init_done[c] & ~ch_busy[c] & ~mark_ch[c];
      for (int b = 0; b < 2; b++) begin
        suspend_ok[c][b] = cfg_ch_entries[c][b][EP_SUSPEND].valid & cfg_ch_entries[c][b][EP_RESUME].valid;
      end
    end
  end

  // LUNs
  pnf_sched_lun_t    [NUM_LUNS-1:0]   lun_q;
  pnf_sched_mate_t   [NUM_LUNS-1:0]   mate;
  logic              [NUM_LUNS-1:0]   lun_free;
  logic              [NUM_LUNS-1:0]   lun_stageable;
  logic              [NUM_LUNS-1:0]   lun_reset_idle;
  logic              [NUM_LUNS-1:0]   lun_reset_hold;
  logic              [NUM_LUNS-1:0]   lun_read_ok;
  logic              [NUM_LUNS-1:0]   lun_suspend_ok;
  logic              [NUM_LUNS-1:0]   lun_suspend_wait;
  logic              [NUM_LUNS-1:0]   lun_parked_read;
  logic              [NUM_LUNS-1:0]   lun_scope_free;
  logic              [NUM_LUNS-1:0]   want_reset;
  logic              [NUM_LUNS-1:0]   want_resume;
  logic              [NUM_LUNS-1:0]   want_retry;
  logic              [NUM_LUNS-1:0]   want_staged;
  logic [NUM_LUNS-1:0][TAG_W-1:0]     suspend_tag;
  logic [NUM_LUNS-1:0][EPOCH_W-1:0]   suspend_epoch;
  logic [NUM_LUNS-1:0][BLOCK_W-1:0]   suspend_block;
  logic [NUM_LUNS-1:0][PAGE_W-1:0]    suspend_page;
  logic              [NUM_LUNS-1:0]   lun_finalize;
  logic              [NUM_LUNS-1:0]   lun_pair_finalize;
  logic              [NUM_LUNS-1:0]   buf_free;
  logic              [NUM_LUNS-1:0]   buf_free_id;
  logic              [NUM_LUNS-1:0]   bank_release;
  logic              [NUM_LUNS-1:0]   bank_release_id;
  logic              [NUM_LUNS-1:0]   restore_owe;
  logic              [NUM_LUNS-1:0]   restore_end;
  logic              [NUM_LUNS-1:0]   restore_stopped;
  logic              [NUM_LUNS-1:0]   restore_hold;
  logic              [NUM_LUNS-1:0]   restore_ce;
  logic              [NUM_LUNS-1:0]   restore_running;
  logic              [NUM_LUNS/2-1:0] recovery_q;
  logic              [NUM_LUNS/2-1:0] recovery_lun_q;
  logic              [NUM_LUNS/2-1:0] recovery_scope_q;
  logic              [NUM_LUNS-1:0]   retry_scope;
  logic              [NUM_LUNS/2-1:0] recovery_set;
  logic              [CH_IDX_W-1:0]   staged_drop_ch;

  logic                 staged_set;
  logic [CH_IDX_W-1:0]  staged_set_ch;
  pnf_sched_grant_t [NUM_CH-1:0] staged_grant;
  logic [LUN_IDX_W-1:0] retry_lun;

  assign retry_lun = LUN_IDX_W'({retry_q.ch, retry_q.lun});

  // Each LUN takes the grant of its own channel's staged record, so the choice among the channels
  // reaches the LUNs only as their one-bit hit.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      staged_grant[c] = '0;
      staged_grant[c].action = ACT_OTHER;
      staged_grant[c].tag = staged_q[c].tag;
      staged_grant[c].opclass = CLS_PROGRAM;
      staged_grant[c].scope = staged_scope[c];
      staged_grant[c].epoch = staged_q[c].epoch;
      staged_grant[c].buf_id = staged_q[c].buf_id;
      staged_grant[c].block = staged_q[c].block;
      staged_grant[c].page = staged_q[c].page;
      staged_grant[c].scramble = staged_q[c].scramble;
      staged_grant[c].pair_valid = staged_q[c].pair_valid;
      staged_grant[c].pair_tag = staged_q[c].pair_tag;
      staged_grant[c].pair_buf = !staged_q[c].buf_id;
      staged_grant[c].pair_block = staged_q[c].pair_block;
    end
  end

  for (genvar l = 0; l < NUM_LUNS; l++) begin : g_lun
    localparam int unsigned C = l / LUNS_PER_CH;
    localparam int unsigned K = l % LUNS_PER_CH;

    pnf_sched_lun #(
      .ENABLED(K / LUNS_PER_CE < NUM_CE)
    ) u_lun (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_limits      (cfg_lun_limits[l]),
      .cfg_suspend_ok  (suspend_ok[C]),
      .has_work        (lun_has_work[l]),
      .ch_buf_available(buf_available[C]),
      .ch_read_ready   (buf_available[C] && !assign_busy),
      .ch_new_read_buffer(new_read_buffer[C]),
      .ch_stage_ready  (!staged_q[C].valid && new_read_buffer[C] && !assign_busy),
      .ch_staged_here  (staged_q[C].valid && staged_q[C].ready && (staged_q[C].lun == CLUN_W'(K))),
      .ch_staged_scope (staged_scope[C]),
      .ce_recovery     (recovery_q[l / 2]),
      .ce_recovery_mine(recovery_q[l / 2] && (recovery_lun_q[l / 2] == 1'(l % 2))),
      .ce_recovery_scope(recovery_scope_q[l / 2]),
      .restore_hold    (restore_hold[l]),
      .restore_ce      (restore_ce[l]),
      .restore_running (restore_running[l]),
      .mate_in         (mate[l ^ 1]),
      .mate_out        (mate[l]),
      .clear_failed    (cfg_lun_clear_failed[l]),
      .retry_hit       (retry_valid_q && (retry_lun == LUN_IDX_W'(l))),
      .retry_tag       (retry_q.tag),
      .retry_restore   (retry_q.restore),
      .retry_step      (retry_q.retry_step),
      .retry_mask      (retry_q.slot_mask),
      .ev_hit          (ev_seq_q && (ev_lun_q == LUN_IDX_W'(l))),
      .ev_kind         (ev_q.kind),
      .ev_entry        (ev_q.entry),
      .ev_tag          (ev_q.tag),
      .final_hit       (ev_final_q && (ev_lun_q == LUN_IDX_W'(l))),
      .final_tag       (ev_final_tag_q),
      .commit_hit      (commit_valid_q && (commit_lun_q == LUN_IDX_W'(l))),
      .commit_grant    (commit_q.grant),
      .staged_hit      (staged_set && (staged_set_ch == CH_IDX_W'(C)) && (staged_q[C].lun == CLUN_W'(K))),
      .staged_grant    (staged_grant[C]),
      .direct_hit      (direct_valid[C] && (direct_clun[C] == CLUN_W'(K))),
      .direct_kind     (direct_kind[C]),
      .direct_epoch    (direct_epoch[C]),
      .direct_scope    (direct_scope[C]),
      .lun_q           (lun_q[l]),
      .lun_free        (lun_free[l]),
      .lun_stageable   (lun_stageable[l]),
      .lun_reset_idle  (lun_reset_idle[l]),
      .lun_reset_hold  (lun_reset_hold[l]),
      .lun_read_ok     (lun_read_ok[l]),
      .lun_suspend_ok  (lun_suspend_ok[l]),
      .lun_suspend_wait(lun_suspend_wait[l]),
      .lun_parked_read (lun_parked_read[l]),
      .lun_scope_free  (lun_scope_free[l]),
      .pick_request_q  (pick_request[l]),
      .pick_action_q   (pick_action[l]),
      .want_reset      (want_reset[l]),
      .want_resume     (want_resume[l]),
      .want_retry      (want_retry[l]),
      .want_staged     (want_staged[l]),
      .suspend_tag     (suspend_tag[l]),
      .suspend_epoch   (suspend_epoch[l]),
      .suspend_block   (suspend_block[l]),
      .suspend_page    (suspend_page[l]),
      .finalize        (lun_finalize[l]),
      .pair_finalize   (lun_pair_finalize[l]),
      .buf_free        (buf_free[l]),
      .buf_free_id     (buf_free_id[l]),
      .bank_release    (bank_release[l]),
      .bank_release_id (bank_release_id[l]),
      .restore_owe     (restore_owe[l]),
      .restore_end     (restore_end[l]),
      .restore_stopped (restore_stopped[l])
    );

    assign sched_cfg_lun_failed[l] = lun_q[l].failed;
    assign retry_scope[l] = cfg_ch_entries[C][lun_q[l].own_epoch[0]][EP_RETRY_READ].target_scope;
  end

  always_comb begin
    final_held = 1'b0;
    for (int l = 0; l < NUM_LUNS; l++) begin
      final_held |= lun_q[l].final_early | lun_q[l].pair_final_early;
    end
  end

  // While a read of a channel waits to suspend an operation, reads outside a suspension, program
  // stages and pairs take a buffer only when both are free, so the suspend gets the next one released.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      suspend_wait_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        suspend_wait_q[c] <= |lun_suspend_wait[c*LUNS_PER_CH+:LUNS_PER_CH];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      new_read_buffer[c] = suspend_wait_q[c] ? buf_idle[c] : buf_available[c];
    end
  end

  // One recovery per CE, granted once the request is seen. The grant takes the scope of the read's
  // retry step, which decides whether the loop also holds the CE mate.
  for (genvar e = 0; e < NUM_LUNS / 2; e++) begin : g_ce
    assign recovery_set[e] = !recovery_q[e] && (lun_q[2 * e].retry_pending || lun_q[2 * e + 1].retry_pending);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        recovery_q[e] <= 1'b0;
        recovery_lun_q[e] <= 1'b0;
        recovery_scope_q[e] <= 1'b0;
      end else if (recovery_q[e]) begin
        if (lun_finalize[2 * e + int'(recovery_lun_q[e])]) begin
          recovery_q[e] <= 1'b0;
        end
      end else if (lun_q[2 * e].retry_pending) begin
        recovery_q[e] <= 1'b1;
        recovery_lun_q[e] <= 1'b0;
        recovery_scope_q[e] <= retry_scope[2*e];
      end else if (lun_q[2 * e + 1].retry_pending) begin
        recovery_q[e] <= 1'b1;
        recovery_lun_q[e] <= 1'b1;
        recovery_scope_q[e] <= retry_scope[2*e+1];
      end
    end
  end

  // configuration epoch, registered before any use
  logic [NUM_CH-1:0][EPOCH_W-1:0] epoch_q;
  logic [NUM_CH-1:0]              old_bank_q;
  logic [NUM_CH-1:0]              moved;
  logic [NUM_CH-1:0]              moved_q;
  logic [NUM_CH-1:0][1:0]         count_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      old_bank_q <= '0;
      moved_q <= '0;
    end else begin
      epoch_q <= cfg_ch_epoch;
      moved_q <= moved;
      for (int c = 0; c < NUM_CH; c++) begin
        if (moved[c]) begin
          old_bank_q[c] <= epoch_q[c][0];
        end
      end
    end
  end

  // A commit that checked the old epoch counts on its bank a clock after the epoch register moves, so
  // the old bank reads busy in that clock and the configuration bank refuses its shadow writes.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      moved[c] = epoch_q[c] != cfg_ch_epoch[c];
      for (int b = 0; b < 2; b++) begin
        sched_cfg_bank_busy[c][b] = count_busy[c][b] || (moved_q[c] && (old_bank_q[c] == 1'(b)));
      end
    end
  end

  // change marks of this clock, per CE and per channel
  localparam int unsigned NUM_CES = NUM_LUNS / 2;

  logic [NUM_CES-1:0] ce_changed;
  logic [NUM_CH-1:0]  ch_changed;
  logic               staged_drop_load;

  always_comb begin
    ce_changed = '0;
    ch_changed = '0;
    if (ev_seq_q || ev_final_q) begin
      ce_changed[ev_lun_q[LUN_IDX_W-1:1]] = 1'b1;
    end
    if (retry_valid_q) begin
      ce_changed[retry_lun[LUN_IDX_W-1:1]] = 1'b1;
    end
    for (int e = 0; e < NUM_CES; e++) begin
      ce_changed[e] |= recovery_set[e] | (|cfg_lun_clear_failed[2*e+:2]);
    end
    if (ev_staged_q) begin
      ch_changed[ev_ch_q[CH_IDX_W-1:0]] = 1'b1;
    end
    if (release_valid_q) begin
      ch_changed[release_q.ch[CH_IDX_W-1:0]] = 1'b1;
    end
    if (staged_drop_load) begin
      ch_changed[staged_drop_ch] = 1'b1;
    end
    if (commit_valid_q) begin
      ch_changed[channel_of(commit_lun_q)] = 1'b1;
    end
  end

  // Direct and staged loads wait while a pick of the channel is between its copy and its write, so
  // the op register and the LUN states that the copy saw change only through that pick.
  logic [NUM_CH-1:0] pick_here;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      pick_here[c] = (p2_valid_q && (channel_of(p2_lun_q) == CH_IDX_W'(c)))
                  || (p3_valid_q && (channel_of(p3_lun_q) == CH_IDX_W'(c)))
                  || (commit_valid_q && (channel_of(commit_lun_q) == CH_IDX_W'(c)));
    end
  end

  // pick stage 2: copy what the commit reads
  logic [CH_IDX_W-1:0] copy_ch;
  logic [EPOCH_W-1:0]  copy_epoch;
  pnf_sched_copy_t     copy_d;
  pnf_sched_copy_t     copy_q;
  logic                copy_stale_q;

  assign copy_ch = channel_of(p2_lun_q);
  assign copy_epoch = epoch_q[copy_ch];

  always_comb begin
    copy_d = '{
      free: lun_free[p2_lun_q],
      read_ok: lun_read_ok[p2_lun_q],
      parked_read: lun_parked_read[p2_lun_q],
      suspend_ok: lun_suspend_ok[p2_lun_q],
      stageable: lun_stageable[p2_lun_q],
      reset_idle: lun_reset_idle[p2_lun_q],
      mate_reset_idle: lun_reset_idle[p2_lun_q ^ LUN_IDX_W'(1)],
      reset_hold: lun_reset_hold[p2_lun_q],
      scope_free: lun_scope_free[p2_lun_q],
      failed: lun_q[p2_lun_q].failed,
      buf_available: buf_available[copy_ch],
      buf_idle: buf_idle[copy_ch],
      new_read_buffer: new_read_buffer[copy_ch],
      first_free_buf: first_free_buf[copy_ch],
      staged_valid: staged_q[copy_ch].valid,
      ch_busy: ch_busy[copy_ch],
      suspend_wait: suspend_wait_q[copy_ch],
      epoch: copy_epoch,
      entry_valid: '0,
      entry_scope: '0
    };
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      copy_d.entry_valid[k] = cfg_ch_entries[copy_ch][copy_epoch[0]][k].valid;
      copy_d.entry_scope[k] = cfg_ch_entries[copy_ch][copy_epoch[0]][k].target_scope;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      copy_q <= copy_d;
      copy_stale_q <= ce_changed[p2_lun_q[LUN_IDX_W-1:1]] || ch_changed[copy_ch];
    end
  end

  // pick stage 3: check the copy and the marks since, then commit
  logic [CH_IDX_W-1:0]  commit_ch;
  logic [CLUN_W-1:0]    commit_clun;
  logic [EPOCH_W-1:0]   commit_epoch;
  pnf_entry_e           commit_entry;
  logic                 commit_scope;
  logic                 commit_scope_ok;
  logic                 commit_stale;
  logic                 commit_entry_ok;
  logic                 commit_fail;
  logic                 commit_buf;
  logic                 secondary_free;
  pnf_sched_commit_t    commit_d;
  logic                 pair_plane;
  logic [TAG_W-1:0]     pair_tag;
  logic                 pair_ok;

  assign commit_ch = channel_of(p3_lun_q);
  assign commit_clun = p3_lun_q[CLUN_W-1:0];
  assign commit_epoch = copy_q.epoch;
  assign commit_entry = entry_of(p3_class_q);
  assign commit_scope = copy_q.entry_scope[commit_entry];
  assign commit_scope_ok = !commit_scope || copy_q.scope_free;
  assign commit_buf = copy_q.first_free_buf;

  // an event, final, retry request, release, commit, reset or epoch change since the copy cancels
  assign commit_stale = copy_stale_q || ce_changed[p3_lun_q[LUN_IDX_W-1:1]] || ch_changed[commit_ch]
                      || (epoch_q[commit_ch] != copy_q.epoch);
  assign assign_busy = assign_valid_q
                     || (commit_valid_q && (commit_q.grant.action inside {ACT_READ, ACT_SUSPEND, ACT_STAGE}));
  assign commit_entry_ok = p3_valid_q && !commit_stale && entry_valid[p3_tag_q] && entry_head[p3_tag_q]
                         && !entry_marked[p3_tag_q] && (entry_phase[p3_tag_q] == PH_QUEUED)
                         && (entry_lun[p3_tag_q] == GLUN_W'(p3_lun_q)) && !mark_ch[commit_ch]
                         && !(retire_valid && (retire_tag == p3_tag_q));

  // pairs: the partner of the other plane must still be an unmarked queued head of the LUN, and a read
  // or program partner must have the same page and scramble flag and find both buffers free
  logic               pair_kind_ok;
  logic               pair_entry_ok;
  pnf_sched_partner_t pair_payload;

  assign pair_plane = !p3_block_q[0];
  assign pair_tag = p3_pair_tag_q[pair_plane];
  assign pair_payload = partner_payload[pair_plane];

  always_comb begin
    unique case (p3_class_q)
      CLS_ERASE: pair_kind_ok = p3_action_q == ACT_OTHER;
      CLS_READ: pair_kind_ok = (p3_action_q == ACT_READ) && copy_q.free && copy_q.buf_idle
                             && !copy_q.suspend_wait
                             && (pair_payload.page == pick_payload.page)
                             && (pair_payload.scramble == pick_payload.scramble);
      CLS_PROGRAM: pair_kind_ok = (p3_action_q == ACT_STAGE) && copy_q.buf_idle && !copy_q.suspend_wait
                                && (pair_payload.page == pick_payload.page)
                                && (pair_payload.scramble == pick_payload.scramble);
      default: pair_kind_ok = 1'b0;
    endcase
  end

  assign pair_entry_ok = entry_valid[pair_tag] && entry_head[pair_tag] && !entry_marked[pair_tag]
                       && (entry_phase[pair_tag] == PH_QUEUED) && (entry_class[pair_tag] == p3_class_q)
                       && (entry_lun[pair_tag] == GLUN_W'(p3_lun_q)) && (entry_block[pair_tag][0] == pair_plane)
                       && !(retire_valid && (retire_tag == pair_tag));
  assign pair_ok = pair_kind_ok && pair_entry_ok && entry_multi_plane[p3_tag_q] && p3_pair_found_q[pair_plane]
                 && copy_q.entry_valid[EP_MP_FIRST];

  always_comb begin
    commit_ok = 1'b0;
    commit_fail = 1'b0;
    if (commit_entry_ok) begin
      unique case (p3_action_q)
        ACT_READ: commit_ok = copy_q.read_ok && commit_scope_ok
                            && (copy_q.parked_read ? copy_q.buf_available : copy_q.new_read_buffer)
                            && !assign_busy && !copy_q.ch_busy;
        ACT_SUSPEND: commit_ok = copy_q.suspend_ok && commit_scope_ok && copy_q.buf_available
                               && !assign_busy && !copy_q.ch_busy;
        ACT_OTHER: commit_ok = copy_q.free && commit_scope_ok && !copy_q.ch_busy;
        ACT_STAGE: commit_ok = copy_q.stageable && !copy_q.staged_valid && copy_q.new_read_buffer && !assign_busy;
        ACT_RESET: commit_ok = copy_q.reset_idle && copy_q.mate_reset_idle && !copy_q.reset_hold
                             && !copy_q.ch_busy;
        default: commit_fail = copy_q.failed && secondary_free;
      endcase
    end
  end

  always_comb begin
    commit_d.t_level = pick_payload.t_level;
    commit_d.pair_t_level = pair_payload.t_level;
    commit_d.grant = '{
      action: p3_action_q,
      tag: p3_tag_q,
      opclass: p3_class_q,
      scope: commit_scope,
      epoch: commit_epoch,
      buf_id: commit_buf,
      block: p3_block_q,
      page: pick_payload.page,
      scramble: pick_payload.scramble,
      pair_valid: pair_ok,
      pair_tag: pair_tag,
      pair_buf: !commit_buf,
      pair_block: entry_block[pair_tag]
    };
    commit_d.op = '0;
    commit_d.op.tag = p3_tag_q;
    commit_d.op.entry = commit_entry;
    commit_d.op.lun = commit_clun;
    commit_d.op.block = p3_block_q;
    commit_d.op.page = pick_payload.page;
    commit_d.op.epoch = commit_epoch;
    commit_d.op.buf_id = commit_buf;
    commit_d.op.scramble = pick_payload.scramble;
    commit_d.op.feat_addr = pick_payload.feat_addr;
    commit_d.op.feat_param = pick_payload.feat_param;
    commit_d.op.pair_valid = pair_ok;
    commit_d.op.pair_tag = pair_tag;
    commit_d.op.pair_block = entry_block[pair_tag];
    commit_d.op.pair_buf_id = !commit_buf;
  end

  // commit register: the table, LUN, channel and assign writes of a commit land one clock later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= commit_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_ok) begin
      commit_lun_q <= p3_lun_q;
      commit_q <= commit_d;
    end
  end

  // event decode: a read ends with rrm's final, or earlier when the sequencer stops it
  logic             ev_retire;
  logic [TAG_W-1:0] ev_retire_tag;
  logic             ev_cmpl;
  pnf_status_e      ev_cmpl_status;
  logic [TAG_W-1:0] ev_staged_tag;
  logic             ev_staged_retire;

  // a notice from the other buffer of a staged pair belongs to its second half
  /* verilator lint_off UNUSEDSIGNAL */
  pnf_sched_staged_t ev_staged_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ev_staged_rec = staged_q[ev_ch_q[CH_IDX_W-1:0]];
  assign ev_staged_tag = (ev_staged_rec.pair_valid && (ev_staged_buf_q != ev_staged_rec.buf_id))
                       ? ev_staged_rec.pair_tag : ev_staged_rec.tag;
  assign ev_staged_retire = ev_staged_q && (ev_staged_error_q || entry_marked[ev_staged_tag]);

  always_comb begin
    ev_retire = 1'b0;
    ev_retire_tag = ev_final_q ? ev_final_tag_q : ev_q.tag;
    ev_cmpl = 1'b0;
    ev_cmpl_status = ST_ABORTED;
    if (ev_seq_q && (ev_q.entry inside {EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_READ_STATUS, EP_FEATURE, EP_RESET})
        && (ev_q.kind inside {EVT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT})) begin
      ev_retire = 1'b1;
    end
    if ((|lun_finalize) || (|lun_pair_finalize)) begin
      ev_retire = 1'b1;
    end
    if (ev_staged_q) begin
      ev_retire_tag = ev_staged_tag;
      if (ev_staged_retire) begin
        ev_retire = 1'b1;
        ev_cmpl = 1'b1;
        ev_cmpl_status = ev_staged_error_q ? ST_HOST_ERROR : ST_ABORTED;
      end
    end
  end

  // secondary retires: staged drops, sweep, failed LUNs
  logic             sweep_found;
  logic [TAG_W-1:0] sweep_index;
  logic             sweep_go;
  logic             staged_drop_go;

  always_comb begin
    sweep_found = |sweep_candidates;
    sweep_index = first_set(pnf_pkg::NUM_TAGS'(sweep_candidates));
    staged_drop_go = 1'b0;
    staged_drop_ch = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (staged_drop[c]) begin
        staged_drop_go = 1'b1;
        staged_drop_ch = CH_IDX_W'(c);
      end
    end
  end

  // Secondary retires wait for a clock with the event stage empty, so that they need nothing from the
  // LUNs' event decode, and keep the completion register free for a staged notice entering the stage.
  // They also skip a clock with a retire in the retire register, whose entry still looks swept.
  assign secondary_free = !ev_seq_q && !ev_final_q && !ev_staged_q && !cmpl_valid_q && !staged_entering
                        && !retire_valid;
  assign sweep_go = secondary_free && !staged_drop_go && sweep_found && entry_valid[sweep_index]
                  && entry_head[sweep_index] && entry_marked[sweep_index]
                  && (entry_phase[sweep_index] == PH_QUEUED);

  logic              retire_next_valid;
  logic [TAG_W-1:0]  retire_next_tag;
  logic              retire_next_cmpl;
  pnf_status_e       retire_next_status;
  pnf_status_e       retire_status_q;
  logic              drop_load;

  assign drop_load = secondary_free && staged_drop_go;
  assign staged_drop_load = drop_load && !ev_retire;

  always_comb begin
    retire_next_valid = 1'b0;
    retire_next_tag = '0;
    retire_next_cmpl = 1'b0;
    retire_next_status = ST_ABORTED;
    if (ev_retire) begin
      retire_next_valid = 1'b1;
      retire_next_tag = ev_retire_tag;
      retire_next_cmpl = ev_cmpl;
      retire_next_status = ev_cmpl_status;
    end else if (drop_load) begin
      retire_next_valid = 1'b1;
      retire_next_tag = staged_q[staged_drop_ch].tag;
      retire_next_cmpl = 1'b1;
      retire_next_status = entry_marked[staged_q[staged_drop_ch].tag] ? ST_ABORTED : ST_LUN_FAILED;
    end else if (sweep_go) begin
      retire_next_valid = 1'b1;
      retire_next_tag = sweep_index;
      retire_next_cmpl = 1'b1;
    end else if (commit_fail && !staged_drop_go) begin
      retire_next_valid = 1'b1;
      retire_next_tag = p3_tag_q;
      retire_next_cmpl = 1'b1;
      retire_next_status = ST_LUN_FAILED;
    end
  end

  // retire register: the table, bank count and completion updates follow the decision by a clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
      retire_cmpl_q <= 1'b0;
    end else begin
      retire_valid <= retire_next_valid;
      retire_cmpl_q <= retire_next_valid && retire_next_cmpl;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_next_valid) begin
      retire_tag <= retire_next_tag;
      retire_status_q <= retire_next_status;
    end
  end

  logic      cmpl_load;
  pnf_done_t cmpl_next;

  assign cmpl_load = retire_cmpl_q;

  always_comb begin
    cmpl_next = '0;
    cmpl_next.tag = retire_tag;
    cmpl_next.status = retire_status_q;
    cmpl_next.lun_valid = 1'b1;
    cmpl_next.glun = entry_lun[retire_tag];
  end

  // one staged program dispatch a clock, on the table's run port
  always_comb begin
    staged_set = 1'b0;
    staged_set_ch = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (staged_want[c]) begin
        staged_set = 1'b1;
        staged_set_ch = CH_IDX_W'(c);
      end
    end
  end

  // table ports: eligible counts and staged runs
  assign take_valid = commit_valid_q;
  assign take_pair = commit_valid_q && commit_q.grant.pair_valid;
  assign take_lun = GLUN_W'(commit_lun_q);
  assign take_group = group_of(commit_q.grant.opclass);
  assign run_valid = staged_set;
  assign run_tag = staged_q[staged_set_ch].tag;
  assign run_pair_valid = staged_set && staged_q[staged_set_ch].pair_valid;
  assign run_pair_tag = staged_q[staged_set_ch].pair_tag;

  // table phase port of the pick commit
  assign set_valid = commit_valid_q;
  assign set_tag = commit_q.grant.tag;
  assign set_phase = (commit_q.grant.action == ACT_STAGE) ? PH_STAGED : PH_RUNNING;
  assign set_bank = commit_q.grant.epoch[0];
  assign pair_set_valid = commit_valid_q && commit_q.grant.pair_valid;
  assign pair_set_tag = commit_q.grant.pair_tag;
  assign pair_set_phase = set_phase;

  // channels
  // buffer and bank state is read here only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CH-1:0][BUFS_PER_CH-1:0]       buf_busy_q;
  logic [NUM_CH-1:0][1:0][BANK_COUNT_W-1:0] bank_count_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   retire_counted;
  logic                                   assign_taken;
  logic                                   assign_last_taken;
  logic                                   assign_pair_valid_q;
  pnf_buf_assign_t                        assign_pair_q;

  assign retire_counted = retire_valid && entry_counted[retire_tag];
  assign assign_taken = sched_dmover_assign_valid && dmover_sched_assign_ready;
  assign assign_last_taken = assign_taken && !assign_pair_valid_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    localparam int unsigned BASE = c * LUNS_PER_CH;

    pnf_sched_chan #(
      .NUM_TAGS(NUM_TAGS)
    ) u_chan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_seq_valid     (sched_seq_valid[c]),
      .seq_sched_ready     (seq_sched_ready[c]),
      .sched_seq_op        (sched_seq_op[c]),
      .seq_sched_init_done (seq_sched_init_done[c]),
      .cfg_epoch           (epoch_q[c]),
      .cfg_entries         (cfg_ch_entries[c]),
      .mark                (mark_ch[c]),
      .lun_state           (lun_q[BASE +: LUNS_PER_CH]),
      .want_reset          (want_reset[BASE +: LUNS_PER_CH]),
      .want_resume         (want_resume[BASE +: LUNS_PER_CH]),
      .want_retry          (want_retry[BASE +: LUNS_PER_CH]),
      .want_staged         (want_staged[BASE +: LUNS_PER_CH]),
      .lun_failed          (sched_cfg_lun_failed[BASE +: LUNS_PER_CH]),
      .suspend_tag         (suspend_tag[BASE +: LUNS_PER_CH]),
      .suspend_epoch       (suspend_epoch[BASE +: LUNS_PER_CH]),
      .suspend_block       (suspend_block[BASE +: LUNS_PER_CH]),
      .suspend_page        (suspend_page[BASE +: LUNS_PER_CH]),
      .buf_free            (buf_free[BASE +: LUNS_PER_CH]),
      .buf_free_id         (buf_free_id[BASE +: LUNS_PER_CH]),
      .bank_release        (bank_release[BASE +: LUNS_PER_CH]),
      .bank_release_id     (bank_release_id[BASE +: LUNS_PER_CH]),
      .restore_owe         (restore_owe[BASE +: LUNS_PER_CH]),
      .restore_end         (restore_end[BASE +: LUNS_PER_CH]),
      .restore_stopped     (restore_stopped[BASE +: LUNS_PER_CH]),
      .restore_hold        (restore_hold[BASE +: LUNS_PER_CH]),
      .restore_ce          (restore_ce[BASE +: LUNS_PER_CH]),
      .restore_running     (restore_running[BASE +: LUNS_PER_CH]),
      .commit_here         (commit_valid_q && (channel_of(commit_lun_q) == CH_IDX_W'(c))),
      .pick_here           (pick_here[c]),
      .commit_grant        (commit_q.grant),
      .commit_clun         (commit_q.op.lun),
      .commit_op           (commit_q.op),
      .entry_marked        (entry_marked),
      .staged_notice       (ev_staged_q && (ev_ch_q == CH_W'(c)) && !ev_staged_retire),
      .staged_notice_retire(ev_staged_retire && (ev_ch_q == CH_W'(c))),
      .staged_notice_buf   (ev_staged_buf_q),
      .staged_drop_go      (staged_drop_load && (staged_drop_ch == CH_IDX_W'(c))),
      .staged_set          (staged_set && (staged_set_ch == CH_IDX_W'(c))),
      .staged_q            (staged_q[c]),
      .staged_scope        (staged_scope[c]),
      .staged_drop         (staged_drop[c]),
      .staged_want         (staged_want[c]),
      .release_valid       (release_valid_q && (release_q.ch == CH_W'(c))),
      .release_buf         (release_q.buf_id),
      .assign_taken        (assign_last_taken && (assign_q.ch == CH_W'(c))),
      .retire_counted      (retire_counted && (entry_lun[retire_tag][GLUN_W-1-:CH_W] == CH_W'(c))),
      .retire_bank         (entry_bank[retire_tag]),
      .buf_available       (buf_available[c]),
      .buf_idle            (buf_idle[c]),
      .first_free_buf      (first_free_buf[c]),
      .buf_busy_q          (buf_busy_q[c]),
      .bank_count_q        (bank_count_q[c]),
      .bank_busy           (count_busy[c]),
      .busy                (ch_busy[c]),
      .direct_valid        (direct_valid[c]),
      .direct_kind         (direct_kind[c]),
      .direct_clun         (direct_clun[c]),
      .direct_scope        (direct_scope[c]),
      .direct_epoch        (direct_epoch[c])
    );
  end

  // assign register, with the second half of a pair behind it
  logic assign_load;
  logic assign_pair_load;

  assign assign_load = commit_valid_q && (commit_q.grant.action inside {ACT_READ, ACT_SUSPEND, ACT_STAGE});
  assign assign_pair_load = assign_load && commit_q.grant.pair_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assign_valid_q <= 1'b0;
      assign_pair_valid_q <= 1'b0;
    end else if (assign_load) begin
      assign_valid_q <= 1'b1;
      assign_pair_valid_q <= assign_pair_load;
    end else if (assign_taken) begin
      assign_valid_q <= assign_pair_valid_q;
      assign_pair_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (assign_load) begin
      assign_q <= '{
        ch: CH_W'(channel_of(commit_lun_q)),
        buf_id: commit_q.grant.buf_id,
        tag: commit_q.grant.tag,
        is_program: commit_q.grant.action == ACT_STAGE,
        t_level: commit_q.t_level,
        lun: commit_q.op.lun,
        epoch: commit_q.grant.epoch
      };
    end else if (assign_taken && assign_pair_valid_q) begin
      assign_q <= assign_pair_q;
    end
  end

  always_ff @(posedge clk) begin
    if (assign_pair_load) begin
      assign_pair_q <= '{
        ch: CH_W'(channel_of(commit_lun_q)),
        buf_id: commit_q.grant.pair_buf,
        tag: commit_q.grant.pair_tag,
        is_program: commit_q.grant.action == ACT_STAGE,
        t_level: commit_q.pair_t_level,
        lun: commit_q.op.lun,
        epoch: commit_q.grant.epoch
      };
    end
  end

  assign sched_dmover_assign_valid = assign_valid_q;
  assign sched_dmover_assign = assign_q;

  // completion register
  pnf_done_t cmpl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmpl_valid_q <= 1'b0;
    end else if (cmpl_load) begin
      cmpl_valid_q <= 1'b1;
    end else if (cmpl_sched_ready) begin
      cmpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmpl_load) begin
      cmpl_q <= cmpl_next;
    end
  end

  assign sched_cmpl_valid = cmpl_valid_q;
  assign sched_cmpl_done = cmpl_q;

endmodule

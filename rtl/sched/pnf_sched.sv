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

  // soft store
  output logic [NUM_CH-1:0][BUFS_PER_CH-1:0] sched_soft_req,
  input  logic [NUM_CH-1:0][BUFS_PER_CH-1:0] soft_sched_grant,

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
  // only some fields of the registered event, retry and release records are read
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
  logic                             commit_valid_q;
  logic              [LUN_IDX_W-1:0] commit_lun_q;
  pnf_sched_grant_t                 commit_grant_q;
  pnf_seq_op_t                      commit_op_q;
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
    .commit_action_q(commit_grant_q.action),
    .commit_tag_q (commit_grant_q.tag),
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
  logic                           assign_pair_valid_q;
  logic                           assign_busy;
  logic                           assign_taken;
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
  logic              [NUM_LUNS-1:0]   soft_request;
  logic              [NUM_LUNS-1:0]   retry_withdraw;
  logic              [NUM_LUNS-1:0]   retry_withdraw_timeout;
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
      .store_grant     (soft_sched_grant[C][lun_q[l].own_buf]),
      .mate_in         (mate[l ^ 1]),
      .mate_out        (mate[l]),
      .clear_failed    (cfg_lun_clear_failed[l]),
      .retry_hit       (retry_valid_q && (retry_lun == LUN_IDX_W'(l))),
      .retry_tag       (retry_q.tag),
      .retry_restore   (retry_q.restore),
      .retry_step      (retry_q.retry_step),
      .retry_mask      (retry_q.slot_mask),
      .retry_soft      (retry_q.soft_step),
      .ev_hit          (ev_seq_q && (ev_lun_q == LUN_IDX_W'(l))),
      .ev_kind         (ev_q.kind),
      .ev_entry        (ev_q.entry),
      .ev_tag          (ev_q.tag),
      .final_hit       (ev_final_q && (ev_lun_q == LUN_IDX_W'(l))),
      .final_tag       (ev_final_tag_q),
      .commit_hit      (commit_valid_q && (commit_lun_q == LUN_IDX_W'(l))),
      .commit_grant    (commit_grant_q),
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
      .soft_request    (soft_request[l]),
      .retry_withdraw  (retry_withdraw[l]),
      .retry_withdraw_timeout(retry_withdraw_timeout[l]),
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

  // one soft store request per recovery context, named by the read's buffer
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BUFS_PER_CH; b++) begin
        sched_soft_req[c][b] = 1'b0;
        for (int k = 0; k < LUNS_PER_CH; k++) begin
          sched_soft_req[c][b] |= soft_request[c*LUNS_PER_CH+k] && (lun_q[c*LUNS_PER_CH+k].own_buf == 1'(b));
        end
      end
    end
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
      pick_here[c] = (p2_valid_q && (channel_of(p2_lun_q) == CH_IDX_W'(c))) ||
        (p3_valid_q && (channel_of(p3_lun_q) == CH_IDX_W'(c))) ||
        (commit_valid_q && (channel_of(commit_lun_q) == CH_IDX_W'(c)));
    end
  end

  // pick stages 2 and 3, commit and assign registers
  logic commit_fail;
  logic secondary_free;

  pnf_sched_commit #(
    .NUM_CH  (NUM_CH),
    .NUM_TAGS(NUM_TAGS)
  ) u_commit (
    .clk                (clk),
    .rst_n              (rst_n),
    .p2_valid_q         (p2_valid_q),
    .p2_lun_q           (p2_lun_q),
    .p3_valid_q         (p3_valid_q),
    .p3_lun_q           (p3_lun_q),
    .p3_action_q        (p3_action_q),
    .p3_tag_q           (p3_tag_q),
    .p3_class_q         (p3_class_q),
    .p3_block_q         (p3_block_q),
    .p3_pair_found_q    (p3_pair_found_q),
    .p3_pair_tag_q      (p3_pair_tag_q),
    .pick_payload       (pick_payload),
    .partner_payload    (partner_payload),
    .lun_free           (lun_free),
    .lun_read_ok        (lun_read_ok),
    .lun_parked_read    (lun_parked_read),
    .lun_suspend_ok     (lun_suspend_ok),
    .lun_stageable      (lun_stageable),
    .lun_reset_idle     (lun_reset_idle),
    .lun_reset_hold     (lun_reset_hold),
    .lun_scope_free     (lun_scope_free),
    .lun_failed         (sched_cfg_lun_failed),
    .buf_available      (buf_available),
    .buf_idle           (buf_idle),
    .new_read_buffer    (new_read_buffer),
    .first_free_buf     (first_free_buf),
    .suspend_wait_q     (suspend_wait_q),
    .ch_busy            (ch_busy),
    .mark_ch            (mark_ch),
    .staged_q           (staged_q),
    .epoch_q            (epoch_q),
    .cfg_ch_entries     (cfg_ch_entries),
    .ce_changed         (ce_changed),
    .ch_changed         (ch_changed),
    .entry_valid        (entry_valid),
    .entry_head         (entry_head),
    .entry_marked       (entry_marked),
    .entry_multi_plane  (entry_multi_plane),
    .entry_phase        (entry_phase),
    .entry_class        (entry_class),
    .entry_lun          (entry_lun),
    .entry_block        (entry_block),
    .retire_valid       (retire_valid),
    .retire_tag         (retire_tag),
    .secondary_free     (secondary_free),
    .commit_fail        (commit_fail),
    .commit_valid_q     (commit_valid_q),
    .commit_lun_q       (commit_lun_q),
    .commit_grant_q     (commit_grant_q),
    .commit_op_q        (commit_op_q),
    .assign_taken       (assign_taken),
    .assign_busy        (assign_busy),
    .assign_valid_q     (assign_valid_q),
    .assign_pair_valid_q(assign_pair_valid_q),
    .assign_q           (assign_q)
  );

  assign sched_dmover_assign_valid = assign_valid_q;
  assign sched_dmover_assign = assign_q;

  // event decode, secondary retires, retire and completion registers
  logic      ev_staged_retire;
  pnf_done_t cmpl_q;

  pnf_sched_retire #(
    .NUM_CH  (NUM_CH),
    .NUM_TAGS(NUM_TAGS)
  ) u_retire (
    .clk              (clk),
    .rst_n            (rst_n),
    .ev_seq_q         (ev_seq_q),
    .ev_final_q       (ev_final_q),
    .ev_staged_q      (ev_staged_q),
    .ev_ch_q          (ev_ch_q[CH_IDX_W-1:0]),
    .ev_kind          (ev_q.kind),
    .ev_entry         (ev_q.entry),
    .ev_tag           (ev_q.tag),
    .ev_final_tag_q   (ev_final_tag_q),
    .ev_staged_error_q(ev_staged_error_q),
    .ev_staged_buf_q  (ev_staged_buf_q),
    .staged_entering  (staged_entering),
    .lun_finalize     (lun_finalize),
    .lun_pair_finalize(lun_pair_finalize),
    .staged_q         (staged_q),
    .staged_drop      (staged_drop),
    .ev_staged_retire (ev_staged_retire),
    .staged_drop_load (staged_drop_load),
    .staged_drop_ch   (staged_drop_ch),
    .sweep_candidates (sweep_candidates),
    .entry_valid      (entry_valid),
    .entry_head       (entry_head),
    .entry_marked     (entry_marked),
    .entry_phase      (entry_phase),
    .entry_lun        (entry_lun),
    .commit_fail      (commit_fail),
    .p3_tag_q         (p3_tag_q),
    .secondary_free   (secondary_free),
    .retire_valid     (retire_valid),
    .retire_tag       (retire_tag),
    .retire_cmpl_q    (retire_cmpl_q),
    .cmpl_sched_ready (cmpl_sched_ready),
    .cmpl_valid_q     (cmpl_valid_q),
    .cmpl_q           (cmpl_q)
  );

  assign sched_cmpl_valid = cmpl_valid_q;
  assign sched_cmpl_done = cmpl_q;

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
  assign take_pair = commit_valid_q && commit_grant_q.pair_valid;
  assign take_lun = GLUN_W'(commit_lun_q);
  assign take_group = group_of(commit_grant_q.opclass);
  assign run_valid = staged_set;
  assign run_tag = staged_q[staged_set_ch].tag;
  assign run_pair_valid = staged_set && staged_q[staged_set_ch].pair_valid;
  assign run_pair_tag = staged_q[staged_set_ch].pair_tag;

  // table phase port of the pick commit
  assign set_valid = commit_valid_q;
  assign set_tag = commit_grant_q.tag;
  assign set_phase = (commit_grant_q.action == ACT_STAGE) ? PH_STAGED : PH_RUNNING;
  assign set_bank = commit_grant_q.epoch[0];
  assign pair_set_valid = commit_valid_q && commit_grant_q.pair_valid;
  assign pair_set_tag = commit_grant_q.pair_tag;
  assign pair_set_phase = set_phase;

  // channels
  // buffer and bank state is read here only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CH-1:0][BUFS_PER_CH-1:0]       buf_busy_q;
  logic [NUM_CH-1:0][1:0][BANK_COUNT_W-1:0] bank_count_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   retire_counted;
  logic                                   assign_last_taken;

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
      .retry_withdraw      (retry_withdraw[BASE +: LUNS_PER_CH]),
      .retry_withdraw_timeout(retry_withdraw_timeout[BASE +: LUNS_PER_CH]),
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
      .commit_grant        (commit_grant_q),
      .commit_clun         (commit_op_q.lun),
      .commit_op           (commit_op_q),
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

endmodule

module pnf_sched
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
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

  localparam int unsigned NUM_SRC = NUM_CH + 2;
  localparam int unsigned SRC_W = $clog2(NUM_SRC);
  localparam int unsigned SRC_FINAL = NUM_CH;
  localparam int unsigned SRC_STAGED = NUM_CH + 1;
  localparam int unsigned LUN_IDX_W = $clog2(NUM_LUNS);
  localparam int unsigned BANK_COUNT_W = TAG_W + 2;
  localparam int unsigned CH_SHIFT = $clog2(LUNS_PER_CH);

  // input registers; status, results and step counts belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [NUM_CH-1:0] evt_valid_q;
  pnf_seq_evt_t    [NUM_CH-1:0] evt_q;
  logic                         final_valid_q;
  pnf_read_final_t              final_q;
  logic                         retry_valid_q;
  pnf_retry_req_t               retry_q;
  logic                         staged_valid_q;
  pnf_buf_event_t               staged_evt_q;
  logic                         release_valid_q;
  pnf_buf_event_t               release_q;
  pnf_seq_evt_t                 ev;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         running_q;

  // state
  pnf_sched_lun_t    [NUM_LUNS-1:0]   lun_q;
  pnf_sched_lun_t    [NUM_LUNS-1:0]   lun_d;
  logic              [NUM_LUNS/2-1:0] recovery_q;
  logic              [NUM_LUNS/2-1:0] recovery_lun_q;
  logic              [NUM_LUNS/2-1:0] recovery_d;
  logic              [NUM_LUNS/2-1:0] recovery_lun_d;
  logic              [NUM_CH-1:0][BUFS_PER_CH-1:0] buf_busy_q;
  logic              [NUM_CH-1:0][BUFS_PER_CH-1:0] buf_busy_d;
  pnf_sched_staged_t [NUM_CH-1:0]     staged_q;
  pnf_sched_staged_t [NUM_CH-1:0]     staged_d;
  logic [NUM_CH-1:0][1:0][BANK_COUNT_W-1:0] bank_count_q;

  // outputs
  logic            [NUM_CH-1:0] op_valid_q;
  logic            [NUM_CH-1:0] op_waits_assign_q;
  pnf_seq_op_t     [NUM_CH-1:0] op_q;
  logic                         assign_valid_q;
  pnf_buf_assign_t              assign_q;
  logic                         cmpl_valid_q;
  pnf_done_t                    cmpl_q;

  // table
  logic                                retire_valid;
  logic              [TAG_W-1:0]       retire_tag;
  logic                                set_valid;
  logic              [TAG_W-1:0]       set_tag;
  pnf_sched_phase_e                    set_phase;
  logic                                set_bank;
  logic              [NUM_CH-1:0]      mark_ch;
  logic                                query_valid;
  logic              [GLUN_W-1:0]      query_lun;
  logic              [3:0]             query_groups;
  logic              [NUM_TAGS-1:0]    query_match;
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

  assign mark_ch = cfg_ch_abort | cfg_ch_offline;

  // intake stays closed while a retire waits, so a returning tag always finds its entry free
  assign sched_fe_ready = running_q & ~|evt_valid_q & ~final_valid_q & ~staged_valid_q;
  assign enq_valid = fe_sched_valid & sched_fe_ready;

  pnf_sched_table #(
    .NUM_CH(NUM_CH)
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
    .mark_ch         (mark_ch),
    .query_valid     (query_valid),
    .query_lun       (query_lun),
    .query_groups    (query_groups),
    .query_match     (query_match),
    .entry_valid     (entry_valid),
    .entry_head      (entry_head),
    .entry_marked    (entry_marked),
    .entry_counted   (entry_counted),
    .entry_bank      (entry_bank),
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
    .ram_waddr(fe_sched_entry.tag),
    .ram_wdata(enq_payload),
    .ram_re   (payload_re),
    .ram_raddr(payload_raddr),
    .ram_rdata(pick_payload)
  );

  // input registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign sched_seq_evt_ready = running_q ? ~evt_valid_q : '0;
  assign sched_rrm_final_ready = running_q & ~final_valid_q;
  assign sched_rrm_retry_ready = running_q & ~retry_valid_q;
  assign sched_dmover_staged_ready = running_q & ~staged_valid_q;
  assign sched_dmover_release_ready = running_q & ~release_valid_q;

  // event unit: one event, final or staged notice a clock
  logic [NUM_SRC-1:0] source_request;
  logic               source_valid;
  logic [SRC_W-1:0]   source_index;
  logic               event_taken;

  always_comb begin
    source_request = '0;
    source_request[NUM_CH-1:0] = evt_valid_q;
    source_request[SRC_FINAL] = final_valid_q;
    source_request[SRC_STAGED] = staged_valid_q & ~cmpl_valid_q;
  end

  pnf_sched_rr #(
    .WIDTH(NUM_SRC)
  ) u_event_rr (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (source_request),
    .advance    (1'b1),
    .grant_valid(source_valid),
    .grant_index(source_index)
  );

  assign event_taken = source_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= '0;
      final_valid_q <= 1'b0;
      retry_valid_q <= 1'b0;
      staged_valid_q <= 1'b0;
      release_valid_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (seq_sched_evt_valid[c] && sched_seq_evt_ready[c]) begin
          evt_valid_q[c] <= 1'b1;
        end else if (event_taken && source_index == SRC_W'(c)) begin
          evt_valid_q[c] <= 1'b0;
        end
      end
      if (rrm_sched_final_valid && sched_rrm_final_ready) begin
        final_valid_q <= 1'b1;
      end else if (event_taken && source_index == SRC_W'(SRC_FINAL)) begin
        final_valid_q <= 1'b0;
      end
      if (dmover_sched_staged_valid && sched_dmover_staged_ready) begin
        staged_valid_q <= 1'b1;
      end else if (event_taken && source_index == SRC_W'(SRC_STAGED)) begin
        staged_valid_q <= 1'b0;
      end
      retry_valid_q <= rrm_sched_retry_valid & sched_rrm_retry_ready;
      release_valid_q <= dmover_sched_release_valid & sched_dmover_release_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (seq_sched_evt_valid[c] && sched_seq_evt_ready[c]) begin
        evt_q[c] <= seq_sched_evt[c];
      end
    end
    if (rrm_sched_final_valid && sched_rrm_final_ready) begin
      final_q <= rrm_sched_final;
    end
    if (rrm_sched_retry_valid && sched_rrm_retry_ready) begin
      retry_q <= rrm_sched_retry;
    end
    if (dmover_sched_staged_valid && sched_dmover_staged_ready) begin
      staged_evt_q <= dmover_sched_staged;
    end
    if (dmover_sched_release_valid && sched_dmover_release_ready) begin
      release_q <= dmover_sched_release;
    end
  end

  // lun helpers
  function automatic logic [LUN_IDX_W-1:0] mate_of(input logic [LUN_IDX_W-1:0] index);
    return index ^ LUN_IDX_W'(1);
  endfunction

  logic [NUM_LUNS-1:0] lun_free;
  logic [NUM_LUNS-1:0] lun_quiet;
  logic [NUM_LUNS-1:0] lun_stageable;
  logic [NUM_LUNS-1:0] lun_reset_clear;

  always_comb begin
    for (int l = 0; l < NUM_LUNS; l++) begin
      lun_quiet[l] = ~lun_q[l].own_valid & ~lun_q[l].mate_hold & ~lun_q[l].resetting
                   & ~lun_q[l].reset_pending & ~lun_q[l].failed;
      lun_free[l] = lun_quiet[l] & ~recovery_q[l / 2];
      lun_stageable[l] = ~lun_q[l].failed & ~lun_q[l].resetting & ~lun_q[l].reset_pending
                       & (~lun_q[l].own_valid | (lun_q[l].own_class == CLS_READ));
      lun_reset_clear[l] = ~lun_q[l].resetting & ~lun_q[l].reset_pending;
    end
  end

  // a target-scope op also needs the other LUN quiet, or failed
  function automatic logic scope_clear(input logic [LUN_IDX_W-1:0] index, input logic scope);
    return ~scope | lun_free[mate_of(index)] | lun_q[mate_of(index)].failed;
  endfunction

  function automatic logic [GLUN_W-1:0] glun_index(input int unsigned ch, input logic [CLUN_W-1:0] clun);
    return GLUN_W'(ch * LUNS_PER_CH) + GLUN_W'(clun);
  endfunction

  logic [NUM_CH-1:0] buf_available;
  logic [NUM_CH-1:0] first_free_buf;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      buf_available[c] = ~&buf_busy_q[c];
      first_free_buf[c] = buf_busy_q[c][0];
    end
  end

  // pick stage 0: round robin over LUNs with something to do
  logic [NUM_CH-1:0]   pipe_busy;
  logic [NUM_CH-1:0]   ch_open;
  logic [NUM_LUNS-1:0] staged_here;
  logic [NUM_LUNS-1:0] pick_request;
  pnf_sched_action_e [NUM_LUNS-1:0] pick_action;
  logic                pick_grant_valid;
  logic [LUN_IDX_W-1:0] pick_grant;

  logic                 p1_valid_q;
  logic [LUN_IDX_W-1:0] p1_lun_q;
  pnf_sched_action_e    p1_action_q;
  logic                 p2_valid_q;
  logic [LUN_IDX_W-1:0] p2_lun_q;
  pnf_sched_action_e    p2_action_q;
  logic                 p3_valid_q;
  logic [LUN_IDX_W-1:0] p3_lun_q;
  pnf_sched_action_e    p3_action_q;
  logic [TAG_W-1:0]     p3_tag_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      pipe_busy[c] = (p1_valid_q && int'(p1_lun_q[LUN_IDX_W-1:CH_SHIFT]) == c)
                   || (p2_valid_q && int'(p2_lun_q[LUN_IDX_W-1:CH_SHIFT]) == c)
                   || (p3_valid_q && int'(p3_lun_q[LUN_IDX_W-1:CH_SHIFT]) == c);
      ch_open[c] = seq_sched_init_done[c] & ~op_valid_q[c] & ~pipe_busy[c] & ~mark_ch[c];
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LUNS; l++) begin
      int unsigned c;
      logic read_work;
      logic program_work;
      logic other_work;
      logic reset_work;
      logic read_ok;
      logic bypass_due;
      c = l / LUNS_PER_CH;
      staged_here[l] = staged_q[c].valid && staged_q[c].ready && staged_q[c].lun == CLUN_W'(l % LUNS_PER_CH);
      read_work = lun_has_work[l][GRP_READ];
      program_work = lun_has_work[l][GRP_PROGRAM];
      other_work = lun_has_work[l][GRP_OTHER];
      reset_work = lun_has_work[l][GRP_RESET];
      bypass_due = (lun_q[l].consecutive_reads >= cfg_lun_limits[l].bypass_limit)
                 && (program_work || other_work || staged_here[l]);
      read_ok = read_work && lun_free[l] && buf_available[c] && !assign_valid_q && !bypass_due;
      pick_request[l] = 1'b0;
      pick_action[l] = ACT_READ;
      if (lun_q[l].failed && (read_work || program_work || other_work || reset_work)) begin
        pick_request[l] = 1'b1;
        pick_action[l] = ACT_FAIL;
      end else if (reset_work && lun_reset_clear[l] && lun_reset_clear[mate_of(LUN_IDX_W'(l))]) begin
        pick_request[l] = 1'b1;
        pick_action[l] = ACT_RESET;
      end else if (read_ok) begin
        pick_request[l] = 1'b1;
        pick_action[l] = ACT_READ;
      end else if (other_work && lun_free[l]) begin
        pick_request[l] = 1'b1;
        pick_action[l] = ACT_OTHER;
      end else if (program_work && lun_stageable[l] && !staged_q[c].valid && buf_available[c]
                   && !assign_valid_q) begin
        pick_request[l] = 1'b1;
        pick_action[l] = ACT_STAGE;
      end
      pick_request[l] = pick_request[l] & ch_open[c] & ((l % LUNS_PER_CH) / LUNS_PER_CE < NUM_CE);
    end
  end

  pnf_sched_rr #(
    .WIDTH(NUM_LUNS)
  ) u_pick_rr (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (pick_request),
    .advance    (1'b1),
    .grant_valid(pick_grant_valid),
    .grant_index(pick_grant)
  );

  // pick stage 1: lun cam in the table
  assign query_valid = p1_valid_q;
  assign query_lun = GLUN_W'(p1_lun_q);

  always_comb begin
    query_groups = '0;
    unique case (p1_action_q)
      ACT_READ: query_groups[GRP_READ] = 1'b1;
      ACT_STAGE: query_groups[GRP_PROGRAM] = 1'b1;
      ACT_OTHER: query_groups[GRP_OTHER] = 1'b1;
      ACT_RESET: query_groups[GRP_RESET] = 1'b1;
      default: query_groups = '1;
    endcase
  end

  // pick stage 2: priority encode, payload read
  logic             match_found;
  logic [TAG_W-1:0] match_tag;

  always_comb begin
    match_found = |query_match;
    match_tag = '0;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (query_match[i]) begin
        match_tag = TAG_W'(i);
      end
    end
  end

  assign payload_re = p2_valid_q & match_found;
  assign payload_raddr = match_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= pick_grant_valid;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q & match_found;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_grant_valid) begin
      p1_lun_q <= pick_grant;
      p1_action_q <= pick_action[pick_grant];
    end
    if (p1_valid_q) begin
      p2_lun_q <= p1_lun_q;
      p2_action_q <= p1_action_q;
    end
    if (p2_valid_q) begin
      p3_lun_q <= p2_lun_q;
      p3_action_q <= p2_action_q;
      p3_tag_q <= match_tag;
    end
  end

  // pick stage 3: check again against this clock's state, then commit
  int unsigned          commit_ch;
  logic [CLUN_W-1:0]    commit_clun;
  logic [LUN_IDX_W-1:0] commit_lun;
  logic [EPOCH_W-1:0]   commit_epoch;
  pnf_entry_e           commit_entry;
  logic                 commit_scope;
  logic                 commit_entry_ok;
  logic                 commit_ok;
  logic                 commit_fail;
  logic                 commit_buf;

  assign commit_ch = int'(p3_lun_q[LUN_IDX_W-1:CH_SHIFT]);
  assign commit_clun = p3_lun_q[CLUN_W-1:0];
  assign commit_lun = p3_lun_q;
  assign commit_epoch = cfg_ch_epoch[commit_ch];
  assign commit_entry = entry_of(entry_class[p3_tag_q]);
  assign commit_scope = cfg_ch_entries[commit_ch][commit_epoch[0]][commit_entry].target_scope;
  assign commit_buf = first_free_buf[commit_ch];
  assign commit_entry_ok = p3_valid_q && entry_valid[p3_tag_q] && entry_head[p3_tag_q]
                         && !entry_marked[p3_tag_q] && entry_phase[p3_tag_q] == PH_QUEUED
                         && entry_lun[p3_tag_q] == GLUN_W'(p3_lun_q) && !mark_ch[commit_ch];

  logic secondary_free;
  logic sweep_go;
  logic [TAG_W-1:0] sweep_tag;
  logic staged_drop_go;
  int unsigned staged_drop_ch;

  always_comb begin
    commit_ok = 1'b0;
    commit_fail = 1'b0;
    if (commit_entry_ok) begin
      unique case (p3_action_q)
        ACT_READ: commit_ok = lun_free[commit_lun] && scope_clear(commit_lun, commit_scope)
                            && buf_available[commit_ch] && !assign_valid_q && !op_valid_q[commit_ch];
        ACT_OTHER: commit_ok = lun_free[commit_lun] && scope_clear(commit_lun, commit_scope)
                             && !op_valid_q[commit_ch];
        ACT_STAGE: commit_ok = lun_stageable[commit_lun] && !staged_q[commit_ch].valid
                             && buf_available[commit_ch] && !assign_valid_q;
        ACT_RESET: commit_ok = lun_reset_clear[commit_lun] && lun_reset_clear[mate_of(commit_lun)]
                             && !op_valid_q[commit_ch];
        default: commit_fail = lun_q[commit_lun].failed && secondary_free;
      endcase
    end
  end

  // event decode
  logic                 ev_seq;
  logic                 ev_final;
  logic                 ev_staged;
  int unsigned          ev_ch;
  logic [LUN_IDX_W-1:0] ev_lun;
  logic                 ev_read_family;
  logic                 ev_read_normal;
  logic                 ev_stopped;
  logic                 ev_retire;
  logic [TAG_W-1:0]     ev_retire_tag;
  logic                 ev_cmpl;
  pnf_status_e          ev_cmpl_status;
  logic                 ev_finalize;
  logic                 ev_reset_dec;

  assign ev_seq = event_taken && source_index < SRC_W'(NUM_CH);
  assign ev_final = event_taken && source_index == SRC_W'(SRC_FINAL);
  assign ev_staged = event_taken && source_index == SRC_W'(SRC_STAGED);
  assign ev_ch = ev_seq ? int'(source_index) : (ev_final ? int'(final_q.ch) : int'(staged_evt_q.ch));
  assign ev = evt_q[ev_ch];
  assign ev_read_family = ev.entry inside {EP_READ, EP_RETRY_READ, EP_RETRY_RESTORE};
  assign ev_read_normal = (ev.entry == EP_RETRY_RESTORE) ? (ev.kind == EVT_DONE) : (ev.kind == EVT_DOUT_DONE);
  assign ev_stopped = ev.kind inside {EVT_TIMEOUT, EVT_RESET_ABORT};

  always_comb begin
    ev_lun = LUN_IDX_W'(glun_index(ev_ch, ev.lun));
    if (ev_final) begin
      ev_lun = LUN_IDX_W'(entry_lun[final_q.tag]);
    end
  end

  // a read ends with rrm's final, or earlier when the sequencer stops it
  always_comb begin
    ev_finalize = 1'b0;
    ev_retire = 1'b0;
    ev_retire_tag = ev.tag;
    ev_cmpl = 1'b0;
    ev_cmpl_status = ST_ABORTED;
    ev_reset_dec = 1'b0;
    if (ev_seq) begin
      if (ev_read_family) begin
        ev_finalize = lun_q[ev_lun].own_valid && lun_q[ev_lun].own_tag == ev.tag
                    && (ev_stopped || (ev_read_normal && lun_q[ev_lun].final_early));
      end else if (ev.entry == EP_LUN_RESET) begin
        ev_reset_dec = 1'b1;
      end else if (ev.entry inside {EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_READ_STATUS, EP_FEATURE, EP_RESET}) begin
        ev_retire = ev.kind inside {EVT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT};
      end
    end
    if (ev_final) begin
      ev_retire_tag = final_q.tag;
      ev_finalize = lun_q[ev_lun].own_valid && lun_q[ev_lun].own_tag == final_q.tag
                  && !lun_q[ev_lun].seq_busy;
    end
    if (ev_finalize) begin
      ev_retire = 1'b1;
      ev_retire_tag = lun_q[ev_lun].own_tag;
    end
    if (ev_staged) begin
      ev_retire_tag = staged_q[staged_evt_q.ch].tag;
      if (staged_evt_q.host_error || entry_marked[staged_q[staged_evt_q.ch].tag]) begin
        ev_retire = 1'b1;
        ev_cmpl = 1'b1;
        ev_cmpl_status = staged_evt_q.host_error ? ST_HOST_ERROR : ST_ABORTED;
      end
    end
  end

  // secondary retires: staged drops, sweep, failed LUNs
  logic sweep_found;
  logic [TAG_W-1:0] sweep_index;
  logic [NUM_CH-1:0] staged_drop;

  always_comb begin
    sweep_found = |sweep_candidates;
    sweep_index = '0;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (sweep_candidates[i]) begin
        sweep_index = TAG_W'(i);
      end
    end
  end

  always_comb begin
    staged_drop_go = 1'b0;
    staged_drop_ch = 0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      staged_drop[c] = staged_q[c].valid && staged_q[c].ready
                     && (entry_marked[staged_q[c].tag]
                         || lun_q[glun_index(c, staged_q[c].lun)].failed);
      if (staged_drop[c]) begin
        staged_drop_go = 1'b1;
        staged_drop_ch = c;
      end
    end
  end

  assign secondary_free = !ev_retire && !cmpl_valid_q;
  assign sweep_tag = sweep_index;
  assign sweep_go = secondary_free && !staged_drop_go && sweep_found && entry_valid[sweep_index]
                  && entry_head[sweep_index] && entry_marked[sweep_index]
                  && entry_phase[sweep_index] == PH_QUEUED;

  logic      cmpl_load;
  pnf_done_t cmpl_next;

  always_comb begin
    retire_valid = 1'b0;
    retire_tag = '0;
    cmpl_load = 1'b0;
    cmpl_next = '0;
    if (ev_retire) begin
      retire_valid = 1'b1;
      retire_tag = ev_retire_tag;
      cmpl_load = ev_cmpl;
      cmpl_next.status = ev_cmpl_status;
    end else if (secondary_free && staged_drop_go) begin
      retire_valid = 1'b1;
      retire_tag = staged_q[staged_drop_ch].tag;
      cmpl_load = 1'b1;
      cmpl_next.status = entry_marked[staged_q[staged_drop_ch].tag] ? ST_ABORTED : ST_LUN_FAILED;
    end else if (sweep_go) begin
      retire_valid = 1'b1;
      retire_tag = sweep_tag;
      cmpl_load = 1'b1;
      cmpl_next.status = ST_ABORTED;
    end else if (commit_fail && !staged_drop_go && !sweep_go) begin
      retire_valid = 1'b1;
      retire_tag = p3_tag_q;
      cmpl_load = 1'b1;
      cmpl_next.status = ST_LUN_FAILED;
    end
    cmpl_next.tag = retire_tag;
    cmpl_next.lun_valid = 1'b1;
    cmpl_next.glun = entry_lun[retire_tag];
  end

  // direct dispatch per channel: die reset after a timeout, then retry steps, then staged programs
  logic [NUM_CH-1:0]                 direct_reset;
  logic [NUM_CH-1:0]                 direct_retry;
  logic [NUM_CH-1:0][CLUN_W-1:0]     direct_clun;
  logic [NUM_CH-1:0]                 staged_go;
  logic [NUM_CH-1:0]                 commit_here;
  logic                              staged_set;
  int unsigned                       staged_set_ch;

  // recovery runs once its CE is granted and both LUNs are off the bus
  logic [NUM_LUNS-1:0] retry_ready;

  always_comb begin
    for (int l = 0; l < NUM_LUNS; l++) begin
      retry_ready[l] = lun_q[l].retry_pending && lun_q[l].own_valid && !lun_q[l].seq_busy
                     && recovery_q[l / 2] && recovery_lun_q[l / 2] == l[0]
                     && !lun_q[l ^ 1].seq_busy && lun_reset_clear[l] && lun_reset_clear[l ^ 1];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      commit_here[c] = commit_ok && commit_ch == c;
      direct_reset[c] = 1'b0;
      direct_retry[c] = 1'b0;
      direct_clun[c] = '0;
      for (int k = LUNS_PER_CH - 1; k >= 0; k--) begin
        if (lun_q[c * LUNS_PER_CH + k].reset_pending && lun_reset_clear[c * LUNS_PER_CH + (k ^ 1)]
            && !lun_q[c * LUNS_PER_CH + k].resetting) begin
          direct_reset[c] = 1'b1;
          direct_clun[c] = CLUN_W'(k);
        end
      end
      if (!direct_reset[c]) begin
        for (int k = LUNS_PER_CH - 1; k >= 0; k--) begin
          if (retry_ready[c * LUNS_PER_CH + k]) begin
            direct_retry[c] = 1'b1;
            direct_clun[c] = CLUN_W'(k);
          end
        end
      end
      if (!seq_sched_init_done[c] || op_valid_q[c] || commit_here[c]) begin
        direct_reset[c] = 1'b0;
        direct_retry[c] = 1'b0;
      end
    end
  end

  // a staged program goes when its LUN is free and reads are not due first
  always_comb begin
    staged_set = 1'b0;
    staged_set_ch = 0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      int unsigned l;
      logic scope;
      l = int'(glun_index(c, staged_q[c].lun));
      scope = cfg_ch_entries[c][staged_q[c].epoch[0]][EP_PROGRAM].target_scope;
      staged_go[c] = staged_q[c].valid && staged_q[c].ready && !staged_drop[c] && !mark_ch[c]
                   && lun_free[l] && scope_clear(LUN_IDX_W'(l), scope)
                   && seq_sched_init_done[c] && !op_valid_q[c] && !commit_here[c]
                   && !direct_reset[c] && !direct_retry[c]
                   && (!lun_has_work[l][GRP_READ] || !buf_available[c]
                       || lun_q[l].consecutive_reads >= cfg_lun_limits[l].bypass_limit);
    end
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (staged_go[c] && !(p3_valid_q && commit_ok)) begin
        staged_set = 1'b1;
        staged_set_ch = c;
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      staged_go[c] = staged_set && staged_set_ch == c;
    end
  end

  // table phase port
  always_comb begin
    set_valid = 1'b0;
    set_tag = p3_tag_q;
    set_phase = PH_RUNNING;
    set_bank = commit_epoch[0];
    if (commit_ok) begin
      set_valid = 1'b1;
      set_phase = (p3_action_q == ACT_STAGE) ? PH_STAGED : PH_RUNNING;
    end else if (staged_set) begin
      set_valid = 1'b1;
      set_tag = staged_q[staged_set_ch].tag;
      set_bank = staged_q[staged_set_ch].epoch[0];
    end
  end

  // lun, recovery, buffer and staged next state
  logic [LUN_IDX_W-1:0] retry_lun;
  logic [LUN_IDX_W-1:0] staged_set_lun;
  logic [NUM_CH-1:0][LUN_IDX_W-1:0] direct_lun;

  assign retry_lun = LUN_IDX_W'(glun_index(int'(retry_q.ch), retry_q.lun));
  assign staged_set_lun = LUN_IDX_W'(glun_index(staged_set_ch, staged_q[staged_set_ch].lun));

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      direct_lun[c] = LUN_IDX_W'(glun_index(c, direct_clun[c]));
    end
  end

  always_comb begin
    lun_d = lun_q;
    recovery_d = recovery_q;
    recovery_lun_d = recovery_lun_q;
    buf_busy_d = buf_busy_q;
    staged_d = staged_q;

    for (int l = 0; l < NUM_LUNS; l++) begin
      if (cfg_lun_clear_failed[l]) begin
        lun_d[l].failed = 1'b0;
      end
    end

    // buffers back from the data mover
    if (release_valid_q) begin
      buf_busy_d[release_q.ch][release_q.buf_id] = 1'b0;
    end

    // retry requests wait on their LUN
    if (retry_valid_q) begin
      lun_d[retry_lun].retry_pending = 1'b1;
      lun_d[retry_lun].retry_restore = retry_q.restore;
      lun_d[retry_lun].retry_step = retry_q.retry_step;
      lun_d[retry_lun].retry_mask = retry_q.slot_mask;
    end

    // sequencer events
    if (ev_seq) begin
      if (ev_read_family) begin
        if (lun_q[ev_lun].own_valid && lun_q[ev_lun].own_tag == ev.tag) begin
          lun_d[ev_lun].seq_busy = 1'b0;
        end
        if (ev.kind == EVT_TIMEOUT) begin
          lun_d[ev_lun].reset_pending = 1'b1;
          lun_d[ev_lun].reset_tag = ev.tag;
        end
      end else if (ev.entry == EP_RESET || ev.entry == EP_LUN_RESET) begin
        lun_d[ev_lun].resetting = 1'b0;
        if (lun_q[ev_lun].reset_scope) begin
          lun_d[mate_of(ev_lun)].resetting = 1'b0;
        end
        if (ev.kind == EVT_TIMEOUT) begin
          lun_d[ev_lun].failed = 1'b1;
        end
      end else if (ev_retire) begin
        if (lun_q[ev_lun].own_valid && lun_q[ev_lun].own_tag == ev.tag) begin
          lun_d[ev_lun].own_valid = 1'b0;
          lun_d[ev_lun].seq_busy = 1'b0;
          if (lun_q[ev_lun].own_scope) begin
            lun_d[mate_of(ev_lun)].mate_hold = 1'b0;
          end
          if (lun_q[ev_lun].own_class == CLS_PROGRAM) begin
            buf_busy_d[ev_ch][lun_q[ev_lun].own_buf] = 1'b0;
          end
        end
        if (ev.kind == EVT_TIMEOUT) begin
          lun_d[ev_lun].reset_pending = 1'b1;
          lun_d[ev_lun].reset_tag = ev.tag;
        end
      end
    end

    // rrm final that overtook the read's last event
    if (ev_final && !ev_finalize && lun_q[ev_lun].own_valid && lun_q[ev_lun].own_tag == final_q.tag) begin
      lun_d[ev_lun].final_early = 1'b1;
    end

    if (ev_finalize) begin
      lun_d[ev_lun].own_valid = 1'b0;
      lun_d[ev_lun].seq_busy = 1'b0;
      lun_d[ev_lun].final_early = 1'b0;
      lun_d[ev_lun].retry_pending = 1'b0;
      if (lun_q[ev_lun].own_scope) begin
        lun_d[mate_of(ev_lun)].mate_hold = 1'b0;
      end
      if (recovery_q[ev_lun[LUN_IDX_W-1:1]] && recovery_lun_q[ev_lun[LUN_IDX_W-1:1]] == ev_lun[0]) begin
        recovery_d[ev_lun[LUN_IDX_W-1:1]] = 1'b0;
      end
    end

    // staged notice from the data mover
    if (ev_staged) begin
      if (ev_retire) begin
        staged_d[staged_evt_q.ch].valid = 1'b0;
        buf_busy_d[staged_evt_q.ch][staged_evt_q.buf_id] = 1'b0;
      end else begin
        staged_d[staged_evt_q.ch].ready = 1'b1;
      end
    end

    if (!ev_retire && secondary_free && staged_drop_go) begin
      staged_d[staged_drop_ch].valid = 1'b0;
      buf_busy_d[staged_drop_ch][staged_q[staged_drop_ch].buf_id] = 1'b0;
    end

    // pick commit
    if (commit_ok) begin
      unique case (p3_action_q)
        ACT_READ, ACT_OTHER: begin
          lun_d[commit_lun].own_valid = 1'b1;
          lun_d[commit_lun].own_tag = p3_tag_q;
          lun_d[commit_lun].own_class = entry_class[p3_tag_q];
          lun_d[commit_lun].own_scope = commit_scope;
          lun_d[commit_lun].own_epoch = commit_epoch;
          lun_d[commit_lun].own_buf = commit_buf;
          lun_d[commit_lun].own_page = pick_payload.page;
          lun_d[commit_lun].own_scramble = pick_payload.scramble;
          lun_d[commit_lun].seq_busy = 1'b1;
          lun_d[commit_lun].final_early = 1'b0;
          if (commit_scope) begin
            lun_d[mate_of(commit_lun)].mate_hold = 1'b1;
          end
          if (p3_action_q == ACT_READ) begin
            buf_busy_d[commit_ch][commit_buf] = 1'b1;
            if (lun_q[commit_lun].consecutive_reads != 4'hf) begin
              lun_d[commit_lun].consecutive_reads = lun_q[commit_lun].consecutive_reads + 4'd1;
            end
          end else begin
            lun_d[commit_lun].consecutive_reads = '0;
          end
        end
        ACT_STAGE: begin
          buf_busy_d[commit_ch][commit_buf] = 1'b1;
          staged_d[commit_ch] = '{
            valid: 1'b1,
            ready: 1'b0,
            tag: p3_tag_q,
            lun: commit_clun,
            buf_id: commit_buf,
            epoch: commit_epoch,
            block: entry_block[p3_tag_q],
            page: pick_payload.page,
            scramble: pick_payload.scramble
          };
        end
        ACT_RESET: begin
          lun_d[commit_lun].resetting = 1'b1;
          lun_d[commit_lun].reset_scope = commit_scope;
          if (commit_scope) begin
            lun_d[mate_of(commit_lun)].resetting = 1'b1;
          end
        end
        default: ;
      endcase
    end

    // staged program dispatch
    if (staged_set) begin
      lun_d[staged_set_lun].own_valid = 1'b1;
      lun_d[staged_set_lun].own_tag = staged_q[staged_set_ch].tag;
      lun_d[staged_set_lun].own_class = CLS_PROGRAM;
      lun_d[staged_set_lun].own_scope = cfg_ch_entries[staged_set_ch][staged_q[staged_set_ch].epoch[0]][EP_PROGRAM].target_scope;
      lun_d[staged_set_lun].own_epoch = staged_q[staged_set_ch].epoch;
      lun_d[staged_set_lun].own_buf = staged_q[staged_set_ch].buf_id;
      lun_d[staged_set_lun].seq_busy = 1'b1;
      lun_d[staged_set_lun].final_early = 1'b0;
      lun_d[staged_set_lun].consecutive_reads = '0;
      if (lun_d[staged_set_lun].own_scope) begin
        lun_d[mate_of(staged_set_lun)].mate_hold = 1'b1;
      end
      staged_d[staged_set_ch].valid = 1'b0;
    end

    // die reset and retry dispatch
    for (int c = 0; c < NUM_CH; c++) begin
      if (direct_reset[c]) begin
        lun_d[staged_set_lun].reset_pending = 1'b0;
        lun_d[staged_set_lun].resetting = 1'b1;
        lun_d[staged_set_lun].reset_epoch = cfg_ch_epoch[c];
        lun_d[staged_set_lun].reset_scope = cfg_ch_entries[c][cfg_ch_epoch[c][0]][EP_LUN_RESET].target_scope;
        if (lun_d[staged_set_lun].reset_scope) begin
          lun_d[mate_of(staged_set_lun)].resetting = 1'b1;
        end
      end
      if (direct_retry[c]) begin
        lun_d[staged_set_lun].retry_pending = 1'b0;
        lun_d[staged_set_lun].seq_busy = 1'b1;
      end
    end

    // one recovery per CE, granted once the request is seen
    for (int e = 0; e < NUM_LUNS / 2; e++) begin
      if (!recovery_q[e]) begin
        if (lun_q[2 * e].retry_pending) begin
          recovery_d[e] = 1'b1;
          recovery_lun_d[e] = 1'b0;
        end else if (lun_q[2 * e + 1].retry_pending) begin
          recovery_d[e] = 1'b1;
          recovery_lun_d[e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LUNS; l++) begin
        lun_q[l] <= '0;
      end
      recovery_q <= '0;
      recovery_lun_q <= '0;
      buf_busy_q <= '0;
      staged_q <= '0;
    end else begin
      lun_q <= lun_d;
      recovery_q <= recovery_d;
      recovery_lun_q <= recovery_lun_d;
      buf_busy_q <= buf_busy_d;
      staged_q <= staged_d;
    end
  end

  for (genvar l = 0; l < NUM_LUNS; l++) begin : g_failed
    assign sched_cfg_lun_failed[l] = lun_q[l].failed;
  end

  // op registers
  logic [NUM_CH-1:0] op_load;
  pnf_seq_op_t [NUM_CH-1:0] op_next;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      op_load[c] = 1'b0;
      op_next[c] = '0;
      if (commit_here[c] && p3_action_q != ACT_STAGE) begin
        op_load[c] = 1'b1;
        op_next[c].tag = p3_tag_q;
        op_next[c].entry = commit_entry;
        op_next[c].lun = commit_clun;
        op_next[c].block = entry_block[p3_tag_q];
        op_next[c].page = pick_payload.page;
        op_next[c].epoch = commit_epoch;
        op_next[c].buf_id = commit_buf;
        op_next[c].scramble = pick_payload.scramble;
        op_next[c].feat_addr = pick_payload.feat_addr;
        op_next[c].feat_param = pick_payload.feat_param;
      end else if (direct_reset[c]) begin
        op_load[c] = 1'b1;
        op_next[c].tag = lun_q[direct_lun[c]].reset_tag;
        op_next[c].entry = EP_LUN_RESET;
        op_next[c].lun = direct_clun[c];
        op_next[c].epoch = cfg_ch_epoch[c];
      end else if (direct_retry[c]) begin
        op_load[c] = 1'b1;
        op_next[c].tag = lun_q[direct_lun[c]].own_tag;
        op_next[c].entry = lun_q[direct_lun[c]].retry_restore ? EP_RETRY_RESTORE : EP_RETRY_READ;
        op_next[c].lun = direct_clun[c];
        op_next[c].block = entry_block[lun_q[direct_lun[c]].own_tag];
        op_next[c].page = lun_q[direct_lun[c]].own_page;
        op_next[c].epoch = lun_q[direct_lun[c]].own_epoch;
        op_next[c].buf_id = lun_q[direct_lun[c]].own_buf;
        op_next[c].scramble = lun_q[direct_lun[c]].own_scramble;
        op_next[c].retry_step = lun_q[direct_lun[c]].retry_step;
        op_next[c].slot_mask = lun_q[direct_lun[c]].retry_mask;
      end else if (staged_go[c]) begin
        op_load[c] = 1'b1;
        op_next[c].tag = staged_q[c].tag;
        op_next[c].entry = EP_PROGRAM;
        op_next[c].lun = staged_q[c].lun;
        op_next[c].block = staged_q[c].block;
        op_next[c].page = staged_q[c].page;
        op_next[c].epoch = staged_q[c].epoch;
        op_next[c].buf_id = staged_q[c].buf_id;
        op_next[c].scramble = staged_q[c].scramble;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= '0;
      op_waits_assign_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (op_load[c]) begin
          op_valid_q[c] <= 1'b1;
          op_waits_assign_q[c] <= commit_here[c] && p3_action_q == ACT_READ;
        end else begin
          if (sched_seq_valid[c] && seq_sched_ready[c]) begin
            op_valid_q[c] <= 1'b0;
          end
          if (sched_dmover_assign_valid && dmover_sched_assign_ready && assign_q.ch == CH_W'(c)) begin
            op_waits_assign_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (op_load[c]) begin
        op_q[c] <= op_next[c];
      end
    end
  end

  // a read's op waits until its buffer assign is taken
  assign sched_seq_valid = op_valid_q & ~op_waits_assign_q;
  assign sched_seq_op = op_q;

  // assign register
  logic assign_load;

  assign assign_load = commit_ok && (p3_action_q == ACT_READ || p3_action_q == ACT_STAGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assign_valid_q <= 1'b0;
    end else if (assign_load) begin
      assign_valid_q <= 1'b1;
    end else if (dmover_sched_assign_ready) begin
      assign_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (assign_load) begin
      assign_q <= '{
        ch: CH_W'(commit_ch),
        buf_id: commit_buf,
        tag: p3_tag_q,
        is_program: p3_action_q == ACT_STAGE,
        t_level: pick_payload.t_level,
        lun: commit_clun,
        epoch: commit_epoch
      };
    end
  end

  assign sched_dmover_assign_valid = assign_valid_q;
  assign sched_dmover_assign = assign_q;

  // completion register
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

  // bank busy counts: an op counts from dispatch, or staging, until it is final
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int b = 0; b < 2; b++) begin
          logic add;
          logic sub_retire;
          logic sub_reset;
          add = (commit_here[c] && p3_action_q != ACT_FAIL && commit_epoch[0] == b[0])
              || (direct_reset[c] && cfg_ch_epoch[c][0] == b[0]);
          sub_retire = retire_valid && entry_counted[retire_tag] && entry_bank[retire_tag] == b[0]
                     && entry_lun[retire_tag][GLUN_W-1-:CH_W] == CH_W'(c);
          sub_reset = ev_reset_dec && ev_ch == c && lun_q[ev_lun].reset_epoch[0] == b[0];
          if (add || sub_retire || sub_reset) begin
            bank_count_q[c][b] <= bank_count_q[c][b] + BANK_COUNT_W'(add)
                                - BANK_COUNT_W'(sub_retire) - BANK_COUNT_W'(sub_reset);
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < 2; b++) begin
        sched_cfg_bank_busy[c][b] = |bank_count_q[c][b];
      end
    end
  end

endmodule

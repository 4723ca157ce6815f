module pnf_sched_commit
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH,
  localparam int unsigned NUM_CES = NUM_LUNS / 2,
  localparam int unsigned LUN_IDX_W = $clog2(NUM_LUNS)
) (
  input  logic clk,
  input  logic rst_n,

  // copy stage and last stage of the pick
  input  logic                  p2_valid_q,
  input  logic [LUN_IDX_W-1:0]  p2_lun_q,
  input  logic                  p3_valid_q,
  input  logic [LUN_IDX_W-1:0]  p3_lun_q,
  input  pnf_sched_action_e     p3_action_q,
  input  logic [TAG_W-1:0]      p3_tag_q,
  input  pnf_opclass_e          p3_class_q,
  input  logic [BLOCK_W-1:0]    p3_block_q,
  input  logic [1:0]            p3_pair_found_q,
  input  logic [1:0][TAG_W-1:0] p3_pair_tag_q,

  // payload and partner memories, read by the pick
  input  pnf_sched_payload_t       pick_payload,
  input  pnf_sched_partner_t [1:0] partner_payload,

  // LUN states
  input  logic [NUM_LUNS-1:0] lun_free,
  input  logic [NUM_LUNS-1:0] lun_read_ok,
  input  logic [NUM_LUNS-1:0] lun_parked_read,
  input  logic [NUM_LUNS-1:0] lun_suspend_ok,
  input  logic [NUM_LUNS-1:0] lun_stageable,
  input  logic [NUM_LUNS-1:0] lun_reset_idle,
  input  logic [NUM_LUNS-1:0] lun_reset_hold,
  input  logic [NUM_LUNS-1:0] lun_scope_free,
  input  logic [NUM_LUNS-1:0] lun_failed,

  // channel states
  input  logic              [NUM_CH-1:0] buf_available,
  input  logic              [NUM_CH-1:0] buf_idle,
  input  logic              [NUM_CH-1:0] new_read_buffer,
  input  logic              [NUM_CH-1:0] first_free_buf,
  input  logic              [NUM_CH-1:0] suspend_wait_q,
  input  logic              [NUM_CH-1:0] ch_busy,
  input  logic              [NUM_CH-1:0] mark_ch,
  input  pnf_sched_staged_t [NUM_CH-1:0] staged_q,

  // configuration
  input  logic             [NUM_CH-1:0][EPOCH_W-1:0] epoch_q,
  input  pnf_entry_table_t [NUM_CH-1:0][1:0]         cfg_ch_entries,

  // change marks of this clock
  input  logic [NUM_CES-1:0] ce_changed,
  input  logic [NUM_CH-1:0]  ch_changed,

  // table view
  input  logic              [NUM_TAGS-1:0]    entry_valid,
  input  logic              [NUM_TAGS-1:0]    entry_head,
  input  logic              [NUM_TAGS-1:0]    entry_marked,
  input  logic              [NUM_TAGS-1:0]    entry_multi_plane,
  input  pnf_sched_phase_e  [NUM_TAGS-1:0]    entry_phase,
  input  pnf_opclass_e      [NUM_TAGS-1:0]    entry_class,
  input  logic [NUM_TAGS-1:0][GLUN_W-1:0]     entry_lun,
  input  logic [NUM_TAGS-1:0][BLOCK_W-1:0]    entry_block,

  // retire register, and a clock free for a secondary retire
  input  logic             retire_valid,
  input  logic [TAG_W-1:0] retire_tag,
  input  logic             secondary_free,
  output logic             commit_fail,

  // commit register
  output logic                 commit_valid_q,
  output logic [LUN_IDX_W-1:0] commit_lun_q,
  output pnf_sched_grant_t     commit_grant_q,
  output pnf_seq_op_t          commit_op_q,

  // assign register
  input  logic            assign_taken,
  output logic            assign_busy,
  output logic            assign_valid_q,
  output logic            assign_pair_valid_q,
  output pnf_buf_assign_t assign_q
);

  localparam int unsigned CH_SHIFT = $clog2(LUNS_PER_CH);
  localparam int unsigned CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // the zero bit keeps the shift inside its operand when there is one channel
  function automatic logic [CH_IDX_W-1:0] channel_of(input logic [LUN_IDX_W-1:0] lun);
    return CH_IDX_W'({1'b0, lun} >> CH_SHIFT);
  endfunction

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
      failed: lun_failed[p2_lun_q],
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
  logic                 commit_ok;
  logic                 commit_buf;
  pnf_sched_commit_t    commit_d;
  pnf_sched_commit_t    commit_q;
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

  assign commit_grant_q = commit_q.grant;
  assign commit_op_q = commit_q.op;

  // assign register, with the second half of a pair behind it
  logic            assign_load;
  logic            assign_pair_load;
  pnf_buf_assign_t assign_pair_q;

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

endmodule

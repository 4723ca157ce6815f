  // behavioral neighbours of the scheduler and the reference bookkeeping

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endtask

  function automatic int glun(input int ch, input int ce, input int lun);
    return ch * LUNS_PER_CH + ce * 2 + lun;
  endfunction

  // reference records per tag
  typedef struct {
    bit           active;
    bit           final_seen;
    pnf_opclass_e opclass;
    int           lun;
    int           block;
    int           seqno;
    int           dispatch_cycle;
    int           final_cycle;
    int           cmpl_status;
    int           cmpl_cycle;
    int           epoch;
    int           buf_id;
    int           page;
    bit           multi_plane;
  } cmd_t;

  cmd_t cmds[NUM_TAGS];
  int   next_seqno;

  // sequencer stub
  typedef struct {
    bit         busy;
    int         tag;
    pnf_entry_e entry;
    int         left;
    int         pair;
  } ctx_t;

  ctx_t         ctx[NUM_LUNS];
  ctx_t         reset_ctx[NUM_LUNS];
  bit           reset_mate[NUM_LUNS];
  bit           hold_lun[NUM_LUNS];
  bit           timeout_lun[NUM_LUNS];
  bit           reset_timeout_lun[NUM_LUNS];
  int           read_held[NUM_LUNS];
  int           op_latency = 20;
  int           erase_latency = 20;
  int           restore_latency = 0;

  // suspension in the sequencer stub
  ctx_t         park[NUM_LUNS];
  ctx_t         susp[NUM_LUNS];
  ctx_t         resume_ctx[NUM_LUNS];
  ctx_t         follow[NUM_LUNS];
  bit           finds_done_lun[NUM_LUNS];
  bit           fail_lun[NUM_LUNS];
  int           susp_latency = 12;
  int           resume_latency = 8;
  int           served_now[NUM_LUNS];
  int           served_max;
  int           suspend_total;
  int           resume_total;
  int           erase_done_cycle = -1;
  bit           fail_tag[NUM_TAGS];
  int           pair_ops;
  int           pair_ops_of[16];

  // recovery stub
  int           retry_plan[NUM_TAGS];
  int           retry_seen[NUM_TAGS];
  typedef struct {
    int             due;
    pnf_retry_req_t req;
  } retry_msg_t;
  retry_msg_t   retry_fifo[$];

  // soft loop of the recovery stub: soft_plan[tag] strobe steps after the center step, 0 for none
  int           soft_plan[NUM_TAGS];
  int           soft_seen[NUM_TAGS];
  bit           last_soft[NUM_TAGS];
  int           soft_decode_delay = 30;
  typedef struct {
    int cycle;
    int tag;
    bit timeout;
  } withdraw_log_t;
  withdraw_log_t withdraw_log[$];

  // soft store stub: one owner, oldest request first; store_block keeps it owned from outside the bench
  bit           store_block;
  int           store_owner_ch = -1;
  int           store_owner_buf = -1;
  int           store_owner_tag = -1;
  bit           store_req_seen[NUM_CH][BUFS_PER_CH];
  typedef struct {
    int ch;
    int buf_id;
  } store_key_t;
  store_key_t   store_age[$];
  typedef struct {
    int cycle;
    int ch;
    int buf_id;
    int tag;
  } store_grant_log_t;
  store_grant_log_t store_grants[$];
  int           store_withdrawn;

  // every op the stub takes
  typedef struct {
    int         cycle;
    int         ch;
    pnf_entry_e entry;
    int         tag;
    int         lun;
    int         step;
    int         restore;
    int         epoch;
    bit         soft_step;
    bit         withdraw;
  } op_log_t;
  op_log_t      op_log[$];
  bit           seq_ready_force[NUM_CH];
  bit           evt_stall[NUM_CH];
  pnf_seq_evt_t evq[NUM_CH][$];

  // data mover and recovery stubs
  bit  assign_ready_force = 1'b1;
  int  stage_delay = 6;
  int  rrm_delay = 8;
  int  release_delay = 5;
  bit  rrm_manual;
  bit  host_error_tag[NUM_TAGS];
  int  buf_owner[NUM_CH][BUFS_PER_CH];
  typedef struct {
    int             due;
    pnf_buf_event_t evt;
  } buf_msg_t;
  buf_msg_t staged_q[$];
  buf_msg_t release_q[$];
  typedef struct {
    int              due;
    pnf_read_final_t final_rec;
  } final_msg_t;
  final_msg_t final_q[$];

  // completion stub
  typedef struct {
    int tag;
    int status;
    int cycle;
  } cmpl_log_t;
  cmpl_log_t cmpl_log[$];

  function automatic bit is_array_op(input pnf_entry_e e);
    return e inside {EP_READ, EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_FEATURE, EP_RETRY_READ, EP_RETRY_RESTORE};
  endfunction

  // scope as the sequencer sees it, from the bank of the op's own epoch
  function automatic bit op_target(input int c, input pnf_seq_op_t op);
    return cfg_ch_entries[c][op.epoch[0]][op.entry].target_scope;
  endfunction

  task automatic mark_final(input int tag);
    cmds[tag].final_seen = 1'b1;
    cmds[tag].final_cycle = cycle;
  endtask

  function automatic pnf_seq_evt_t make_evt(input int tag, input int lun, input pnf_entry_e e, input pnf_seq_evt_e kind,
                                            input bit op_failed = 1'b0);
    pnf_seq_evt_t ev;
    ev = '0;
    ev.tag = TAG_W'(tag);
    ev.lun = CLUN_W'(lun % LUNS_PER_CH);
    ev.entry = e;
    ev.kind = kind;
    unique case (kind)
      EVT_TIMEOUT: ev.status = ST_TIMEOUT;
      EVT_RESET_ABORT: ev.status = ST_ABORTED_BY_RESET;
      default: ev.status = ST_SUCCESS;
    endcase
    if (op_failed) begin
      ev.status = (e == EP_PROGRAM) ? ST_PROGRAM_FAIL : ST_ERASE_FAIL;
    end
    return ev;
  endfunction

  // every ended op of a LUN: a context that a reset stops reports first
  task automatic stop_one(input int l, inout ctx_t c);
    if (c.busy) begin
      evq[l / LUNS_PER_CH].push_back(make_evt(c.tag, l, c.entry, EVT_RESET_ABORT));
      if (c.pair >= 0) begin
        evq[l / LUNS_PER_CH].push_back(make_evt(c.pair, l, c.entry, EVT_RESET_ABORT));
      end
      c.busy = 1'b0;
    end
  endtask

  task automatic stop_ctx(input int l);
    stop_one(l, susp[l]);
    stop_one(l, resume_ctx[l]);
    stop_one(l, ctx[l]);
    stop_one(l, park[l]);
    stop_one(l, follow[l]);
  endtask

  // a read that enters the array while an op is parked
  task automatic count_served(input int l);
    if (park[l].busy) begin
      served_now[l]++;
      if (served_now[l] > served_max) served_max = served_now[l];
    end
  endtask

  bit trace;
  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (rst_n && trace) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (sched_seq_valid[c] && seq_sched_ready[c])
          $display("%0d op ch%0d %s tag %0d lun %0d blk %0d buf %0d", cycle, c, sched_seq_op[c].entry.name(),
                   sched_seq_op[c].tag, sched_seq_op[c].lun, sched_seq_op[c].block, sched_seq_op[c].buf_id);
        if (seq_sched_evt_valid[c] && sched_seq_evt_ready[c])
          $display("%0d evt ch%0d %s %s tag %0d", cycle, c, seq_sched_evt[c].entry.name(),
                   seq_sched_evt[c].kind.name(), seq_sched_evt[c].tag);
      end
      if (sched_dmover_assign_valid && dmover_sched_assign_ready)
        $display("%0d assign tag %0d buf %0d prog %0b", cycle, sched_dmover_assign.tag, sched_dmover_assign.buf_id,
                 sched_dmover_assign.is_program);
      if (dut.retire_valid) $display("%0d retire tag %0d", cycle, dut.retire_tag);
      if (rrm_sched_final_valid && sched_rrm_final_ready) $display("%0d final tag %0d", cycle, rrm_sched_final.tag);
      if (dmover_sched_release_valid && sched_dmover_release_ready) $display("%0d release buf %0d", cycle, dmover_sched_release.buf_id);
      if (dmover_sched_staged_valid && sched_dmover_staged_ready) $display("%0d staged buf %0d", cycle, dmover_sched_staged.buf_id);
      if (dut.p3_valid_q) $display("%0d p3 lun %0d act %s tag %0d ok %0b", cycle, dut.p3_lun_q, dut.p3_action_q.name(), dut.p3_tag_q, dut.u_commit.commit_ok);
    end
  end

  // ops into the sequencer stub
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (sched_seq_valid[c] && seq_sched_ready[c]) begin
          pnf_seq_op_t op;
          int l;
          op = sched_seq_op[c];
          l = c * LUNS_PER_CH + int'(op.lun);
          op_log.push_back('{cycle: cycle, ch: c, entry: op.entry, tag: int'(op.tag), lun: l,
                             step: int'(op.retry_step), restore: int'(op.entry == EP_RETRY_RESTORE),
                             epoch: int'(op.epoch), soft_step: op.soft_step, withdraw: op.withdraw});
          if (op.entry == EP_RETRY_READ && op.soft_step) begin
            if (!op.withdraw && op.retry_step == '0
                && (store_owner_ch != c || store_owner_buf != int'(op.buf_id))) begin
              fail($sformatf("soft step 0 of tag %0d without the store", op.tag));
            end
            if (!op.withdraw && int'(op.retry_step) != ((op.retry_step == '0) ? 0 : soft_seen[op.tag] + 1)) begin
              fail($sformatf("soft step %0d of tag %0d after step %0d", op.retry_step, op.tag, soft_seen[op.tag]));
            end
            soft_seen[op.tag] = int'(op.retry_step);
            last_soft[op.tag] = 1'b1;
          end else if (op.entry == EP_RETRY_READ) begin
            retry_seen[op.tag] = int'(op.retry_step);
            last_soft[op.tag] = 1'b0;
          end
          if (op.entry == EP_RETRY_READ && cmds[op.tag].active
              && (op.pair_valid || int'(op.block) != cmds[op.tag].block || int'(op.buf_id) != cmds[op.tag].buf_id)) begin
            fail($sformatf("%s of tag %0d on block %0d buffer %0d, the read has block %0d buffer %0d",
                           op.entry.name(), op.tag, op.block, op.buf_id, cmds[op.tag].block, cmds[op.tag].buf_id));
          end
          if (op.withdraw) begin
            // a withdrawn step runs no bus cycle and ends at once
            pnf_seq_evt_t ev;
            if (op.entry != EP_RETRY_READ || !op.soft_step || op.retry_step != '0) begin
              fail($sformatf("withdrawn %s of tag %0d is not a soft step 0", op.entry.name(), op.tag));
            end
            ev = make_evt(int'(op.tag), l, EP_RETRY_READ, EVT_RESET_ABORT);
            if (op.withdraw_timeout) ev.status = ST_TIMEOUT;
            evq[c].push_back(ev);
            withdraw_log.push_back('{cycle: cycle, tag: int'(op.tag), timeout: op.withdraw_timeout});
          end else if (op.entry inside {EP_RESET, EP_LUN_RESET}) begin
            stop_ctx(l);
            if (op_target(c, op)) begin
              stop_ctx(l ^ 1);
            end
            reset_ctx[l] = '{busy: 1'b1, tag: int'(op.tag), entry: op.entry, left: op_latency, pair: -1};
            reset_mate[l] = op_target(c, op);
          end else if (op.entry == EP_SUSPEND) begin
            // the op may end while its suspend is on the way, and the suspend then finds it done
            if (park[l].busy || susp[l].busy || resume_ctx[l].busy
                || (ctx[l].busy && (ctx[l].tag != int'(op.tag) || !(ctx[l].entry inside {EP_ERASE, EP_PROGRAM})))) begin
              fail($sformatf("suspend of tag %0d that does not run on LUN %0d", op.tag, l));
            end
            susp[l] = '{busy: 1'b1, tag: int'(op.tag), entry: EP_SUSPEND, left: susp_latency, pair: -1};
            suspend_total++;
          end else if (op.entry == EP_RESUME) begin
            if (!park[l].busy || park[l].tag != int'(op.tag) || ctx[l].busy || resume_ctx[l].busy) begin
              fail($sformatf("resume of tag %0d that is not parked on LUN %0d", op.tag, l));
            end
            resume_ctx[l] = '{busy: 1'b1, tag: int'(op.tag), entry: EP_RESUME, left: resume_latency, pair: -1};
            resume_total++;
          end else if (is_array_op(op.entry) && susp[l].busy) begin
            if (follow[l].busy || op.entry != EP_READ) begin
              fail($sformatf("op %s tag %0d behind a suspend on LUN %0d", op.entry.name(), op.tag, l));
            end
            follow[l] = '{busy: 1'b1, tag: int'(op.tag), entry: op.entry, left: op_latency, pair: -1};
          end else if (is_array_op(op.entry)) begin
            if (park[l].busy && op.entry != EP_READ) begin
              fail($sformatf("op %s tag %0d to LUN %0d with a parked op", op.entry.name(), op.tag, l));
            end
            if (op_target(c, op) && (park[l ^ 1].busy || susp[l ^ 1].busy || resume_ctx[l ^ 1].busy)) begin
              fail($sformatf("target-scope op tag %0d while LUN %0d has a suspension", op.tag, l ^ 1));
            end
            if (ctx[l].busy || reset_ctx[l].busy || reset_ctx[l ^ 1].busy || resume_ctx[l].busy) begin
              fail($sformatf("op %s tag %0d to busy LUN %0d", op.entry.name(), op.tag, l));
            end
            if (read_held[l] > 0 && op.entry inside {EP_READ, EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_FEATURE}) begin
              fail($sformatf("op %s tag %0d to LUN %0d held by a read", op.entry.name(), op.tag, l));
            end
            if (op_target(c, op) && ctx[l ^ 1].busy) begin
              fail($sformatf("target-scope op tag %0d while LUN %0d is busy", op.tag, l ^ 1));
            end
            ctx[l] = '{busy: 1'b1, tag: int'(op.tag), entry: op.entry,
                       left: (op.entry == EP_ERASE) ? erase_latency
                             : (op.entry == EP_RETRY_RESTORE && restore_latency > 0) ? restore_latency : op_latency,
                       pair: op.pair_valid ? int'(op.pair_tag) : -1};
            if (op.pair_valid) begin
              pair_ops++;
              pair_ops_of[op.entry]++;
              if (!(op.entry inside {EP_READ, EP_PROGRAM, EP_ERASE}) || op.pair_block[0] == op.block[0]
                  || cmds[op.pair_tag].opclass != cmds[op.tag].opclass
                  || cmds[op.pair_tag].lun != cmds[op.tag].lun) begin
                fail($sformatf("pair of tags %0d and %0d is not one kind on two planes of a LUN", op.tag,
                               op.pair_tag));
              end
              if (op.entry != EP_ERASE && (op.pair_buf_id == op.buf_id || cmds[op.pair_tag].page != cmds[op.tag].page
                                           || !cmds[op.pair_tag].multi_plane || !cmds[op.tag].multi_plane)) begin
                fail($sformatf("read or program pair of tags %0d and %0d breaks the pair rule", op.tag, op.pair_tag));
              end
            end
            count_served(l);
          end else begin
            fail($sformatf("unexpected entry %s", op.entry.name()));
          end
          for (int half = 0; half < 2; half++) begin
          if (op.entry inside {EP_READ, EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_FEATURE, EP_RESET, EP_READ_STATUS}
              && (half == 0 || op.pair_valid)) begin
            int t;
            t = (half == 0) ? int'(op.tag) : int'(op.pair_tag);
            if (!cmds[t].active) begin
              fail($sformatf("dispatch of inactive tag %0d", t));
            end
            cmds[t].dispatch_cycle = cycle;
            cmds[t].epoch = int'(op.epoch);
            cmds[t].buf_id = (half == 0) ? int'(op.buf_id) : int'(op.pair_buf_id);
            if (op.entry == EP_PROGRAM && buf_owner[c][cmds[t].buf_id] != t) begin
              fail($sformatf("program tag %0d runs on buffer %0d it does not own", t, cmds[t].buf_id));
            end
            if (op.entry == EP_READ) begin
              read_held[l]++;
              if (buf_owner[c][cmds[t].buf_id] != t) begin
                fail($sformatf("read tag %0d runs on buffer %0d it does not own", t, cmds[t].buf_id));
              end
            end
            if (op.entry != EP_RESET) begin
              for (int u = 0; u < NUM_TAGS; u++) begin
                if (u != t && cmds[u].active && !cmds[u].final_seen && cmds[u].lun == cmds[t].lun
                    && cmds[u].block == cmds[t].block && cmds[u].seqno < cmds[t].seqno
                    && cmds[u].opclass != CLS_RESET) begin
                  fail($sformatf("tag %0d dispatched ahead of older tag %0d of its block", t, u));
                end
              end
            end
          end
          end
        end
      end

      // contexts count down
      for (int l = 0; l < NUM_LUNS; l++) begin
        if (susp[l].busy) begin
          if (susp[l].left > 0) begin
            susp[l].left--;
          end else if (finds_done_lun[l] || !ctx[l].busy) begin
            // the op ended before the suspend landed and reads its own status next
            evq[l / LUNS_PER_CH].push_back(make_evt(susp[l].tag, l, EP_SUSPEND, EVT_NOT_SUSPENDED, fail_lun[l]));
            if (ctx[l].busy) begin
              ctx[l].left = 4;
            end else begin
              ctx[l] = follow[l];
              follow[l].busy = 1'b0;
            end
            finds_done_lun[l] = 1'b0;
            susp[l].busy = 1'b0;
          end else begin
            evq[l / LUNS_PER_CH].push_back(make_evt(susp[l].tag, l, EP_SUSPEND, EVT_SUSPENDED));
            park[l] = ctx[l];
            ctx[l] = follow[l];
            follow[l].busy = 1'b0;
            served_now[l] = 0;
            if (ctx[l].busy) count_served(l);
            susp[l].busy = 1'b0;
          end
        end
        if (resume_ctx[l].busy) begin
          if (resume_ctx[l].left > 0) begin
            resume_ctx[l].left--;
          end else begin
            evq[l / LUNS_PER_CH].push_back(make_evt(resume_ctx[l].tag, l, EP_RESUME, EVT_RESUMED));
            ctx[l] = park[l];
            park[l].busy = 1'b0;
            resume_ctx[l].busy = 1'b0;
          end
        end
        if (ctx[l].busy && !hold_lun[l] && !susp[l].busy) begin
          if (ctx[l].left > 0) begin
            ctx[l].left--;
          end else begin
            pnf_seq_evt_e kind;
            if (timeout_lun[l] && ctx[l].entry inside {EP_READ, EP_RETRY_READ, EP_PROGRAM, EP_ERASE}) begin
              kind = EVT_TIMEOUT;
              timeout_lun[l] = 1'b0;
            end else if (ctx[l].entry inside {EP_READ, EP_RETRY_READ}) begin
              kind = EVT_DOUT_DONE;
            end else begin
              kind = EVT_DONE;
            end
            evq[l / LUNS_PER_CH].push_back(make_evt(ctx[l].tag, l, ctx[l].entry, kind,
                                                    (fail_lun[l] || fail_tag[ctx[l].tag])
                                                    && ctx[l].entry inside {EP_ERASE, EP_PROGRAM}));
            if (ctx[l].pair >= 0) begin
              evq[l / LUNS_PER_CH].push_back(make_evt(ctx[l].pair, l, ctx[l].entry, kind,
                                                      (fail_lun[l] || fail_tag[ctx[l].pair])
                                                      && ctx[l].entry inside {EP_ERASE, EP_PROGRAM}));
            end
            if (ctx[l].entry inside {EP_ERASE, EP_PROGRAM}) fail_lun[l] = 1'b0;
            if (ctx[l].entry == EP_ERASE) erase_done_cycle = cycle;
            ctx[l] = follow[l];
            follow[l].busy = 1'b0;
          end
        end
        if (reset_ctx[l].busy && !ctx[l].busy && !(reset_mate[l] && ctx[l ^ 1].busy)) begin
          if (reset_ctx[l].left > 0) begin
            reset_ctx[l].left--;
          end else begin
            evq[l / LUNS_PER_CH].push_back(make_evt(reset_ctx[l].tag, l, reset_ctx[l].entry,
                                                    reset_timeout_lun[l] ? EVT_TIMEOUT : EVT_DONE));
            reset_timeout_lun[l] = 1'b0;
            reset_ctx[l].busy = 1'b0;
          end
        end
      end
    end
  end

  // stub outputs change on the falling edge, away from the scheduler's sampling edge
  always @(negedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      seq_sched_evt_valid[c] <= rst_n && evq[c].size() > 0 && !evt_stall[c];
      seq_sched_evt[c] <= (evq[c].size() > 0) ? evq[c][0] : '0;
      seq_sched_ready[c] <= rst_n && seq_ready_force[c];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (seq_sched_evt_valid[c] && sched_seq_evt_ready[c]) begin
          pnf_seq_evt_t ev;
          int l;
          int t;
          ev = evq[c].pop_front();
          l = c * LUNS_PER_CH + int'(ev.lun);
          t = int'(ev.tag);
          if (ev.entry inside {EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_FEATURE, EP_RESET, EP_READ_STATUS}) begin
            mark_final(t);
            if (ev.entry == EP_PROGRAM) begin
              buf_owner[c][cmds[t].buf_id] = -1;
            end
          end else if (ev.entry inside {EP_READ, EP_RETRY_READ}) begin
            if (ev.kind inside {EVT_TIMEOUT, EVT_RESET_ABORT}) begin
              mark_final(t);
              if (read_held[l] > 0) read_held[l]--;
              release_q.push_back('{due: cycle + release_delay,
                                    evt: '{ch: CH_W'(c), buf_id: cmds[t].buf_id[0], host_error: 1'b0}});
            end else if (ev.kind == EVT_DOUT_DONE && !rrm_manual) begin
              int done_steps;
              pnf_retry_req_t req;
              done_steps = (ev.entry == EP_RETRY_READ) ? retry_seen[t] : 0;
              req = '0;
              req.tag = TAG_W'(t);
              req.ch = CH_W'(c);
              req.lun = ev.lun;
              req.slot_mask = 16'h0301;
              if (ev.entry == EP_RETRY_READ && last_soft[t]) begin
                // the soft decode pass follows the last strobe, then the restore
                if (soft_seen[t] < soft_plan[t]) begin
                  req.soft_step = 1'b1;
                  req.retry_step = RETRY_STEP_W'(soft_seen[t] + 1);
                  retry_fifo.push_back('{due: cycle + rrm_delay, req: req});
                end else begin
                  req.slot_mask = '0;
                  req.restore = 1'b1;
                  retry_fifo.push_back('{due: cycle + rrm_delay + soft_decode_delay, req: req});
                end
              end else if (done_steps < retry_plan[t]) begin
                req.retry_step = RETRY_STEP_W'(done_steps + 1);
                retry_fifo.push_back('{due: cycle + rrm_delay, req: req});
              end else if (soft_plan[t] > 0) begin
                req.soft_step = 1'b1;
                retry_fifo.push_back('{due: cycle + rrm_delay, req: req});
              end else if (done_steps > 0) begin
                req.slot_mask = '0;
                req.restore = 1'b1;
                retry_fifo.push_back('{due: cycle + rrm_delay, req: req});
              end else begin
                final_q.push_back('{due: cycle + rrm_delay,
                                    final_rec: '{ch: CH_W'(c), buf_id: cmds[t].buf_id[0], tag: TAG_W'(t),
                                                 retry_steps: '0, fail_map: '0, soft_done: 1'b0}});
              end
            end
          end
        end
      end
    end
  end

  // A pick checks the epoch of its copy stage, so an assign may still carry the epoch that the channel
  // left up to four clocks earlier.
  int unsigned        epoch_moved[NUM_CH];
  logic [EPOCH_W-1:0] epoch_before[NUM_CH];
  logic [EPOCH_W-1:0] epoch_seen[NUM_CH];

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (cfg_ch_epoch[c] != epoch_seen[c]) begin
        epoch_before[c] = epoch_seen[c];
        epoch_moved[c] = cycle;
      end
      epoch_seen[c] = cfg_ch_epoch[c];
    end
  end

  // data mover stub
  always @(negedge clk) dmover_sched_assign_ready <= rst_n && assign_ready_force;

  always @(posedge clk) begin
    if (rst_n && sched_dmover_assign_valid && dmover_sched_assign_ready) begin
      pnf_buf_assign_t a;
      a = sched_dmover_assign;
      if (buf_owner[a.ch][a.buf_id] != -1) begin
        fail($sformatf("buffer %0d of channel %0d assigned to tag %0d while tag %0d owns it",
                       a.buf_id, a.ch, a.tag, buf_owner[a.ch][a.buf_id]));
      end
      buf_owner[a.ch][a.buf_id] = int'(a.tag);
      cmds[a.tag].buf_id = int'(a.buf_id);
      if (a.epoch != cfg_ch_epoch[a.ch] && !(a.epoch == epoch_before[a.ch] && cycle - epoch_moved[a.ch] <= 4)) begin
        fail($sformatf("assign of tag %0d carries epoch %0d, channel is at %0d", a.tag, a.epoch,
                       cfg_ch_epoch[a.ch]));
      end
      if (a.is_program) begin
        staged_q.push_back('{due: cycle + stage_delay,
                             evt: '{ch: a.ch, buf_id: a.buf_id, host_error: host_error_tag[a.tag]}});
      end
    end
  end

  always @(negedge clk) begin
    dmover_sched_staged_valid <= rst_n && staged_q.size() > 0 && staged_q[0].due <= int'(cycle);
    dmover_sched_staged <= (staged_q.size() > 0) ? staged_q[0].evt : '0;
    dmover_sched_release_valid <= rst_n && release_q.size() > 0 && release_q[0].due <= int'(cycle);
    dmover_sched_release <= (release_q.size() > 0) ? release_q[0].evt : '0;
    rrm_sched_final_valid <= rst_n && final_q.size() > 0 && final_q[0].due <= int'(cycle);
    rrm_sched_final <= (final_q.size() > 0) ? final_q[0].final_rec : '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // store requests join the age order as they rise and leave it when they fall before a grant
      for (int c = 0; c < NUM_CH; c++) begin
        for (int b = 0; b < BUFS_PER_CH; b++) begin
          if (sched_soft_req[c][b] && !store_req_seen[c][b]) begin
            store_age.push_back('{ch: c, buf_id: b});
          end
          if (!sched_soft_req[c][b] && store_req_seen[c][b]) begin
            foreach (store_age[i]) begin
              if (store_age[i].ch == c && store_age[i].buf_id == b) begin
                store_age.delete(i);
                store_withdrawn++;
                break;
              end
            end
          end
          store_req_seen[c][b] = sched_soft_req[c][b];
        end
      end
      if (store_owner_ch < 0 && !store_block && store_age.size() > 0) begin
        store_key_t k;
        k = store_age.pop_front();
        store_owner_ch = k.ch;
        store_owner_buf = k.buf_id;
        store_owner_tag = buf_owner[k.ch][k.buf_id];
        store_grants.push_back('{cycle: cycle, ch: k.ch, buf_id: k.buf_id, tag: store_owner_tag});
        if (trace) $display("%0d store grant ch%0d buf %0d tag %0d", cycle, k.ch, k.buf_id, store_owner_tag);
      end

      if (dmover_sched_staged_valid && sched_dmover_staged_ready) begin
        void'(staged_q.pop_front());
      end
      if (dmover_sched_release_valid && sched_dmover_release_ready) begin
        buf_msg_t m;
        m = release_q.pop_front();
        buf_owner[m.evt.ch][m.evt.buf_id] = -1;
        if (int'(m.evt.ch) == store_owner_ch && int'(m.evt.buf_id) == store_owner_buf) begin
          store_owner_ch = -1;
        end
      end
      if (rrm_sched_final_valid && sched_rrm_final_ready) begin
        final_msg_t m;
        int t;
        m = final_q.pop_front();
        t = int'(m.final_rec.tag);
        mark_final(t);
        if (int'(m.final_rec.ch) == store_owner_ch && int'(m.final_rec.buf_id) == store_owner_buf) begin
          store_owner_ch = -1;
        end
        if (read_held[cmds[t].lun] > 0) read_held[cmds[t].lun]--;
        release_q.push_back('{due: cycle + release_delay,
                              evt: '{ch: m.final_rec.ch, buf_id: m.final_rec.buf_id, host_error: 1'b0}});
      end
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < BUFS_PER_CH; b++) begin
        soft_sched_grant[c][b] <= rst_n && store_owner_ch == c && store_owner_buf == b;
      end
    end
  end

  // recovery stub, final only after the restore is taken
  always @(negedge clk) begin
    rrm_sched_retry_valid <= rst_n && retry_fifo.size() > 0 && retry_fifo[0].due <= int'(cycle);
    rrm_sched_retry <= (retry_fifo.size() > 0) ? retry_fifo[0].req : '0;
  end

  always @(posedge clk) begin
    if (rst_n && rrm_sched_retry_valid && sched_rrm_retry_ready) begin
      retry_msg_t m;
      m = retry_fifo.pop_front();
      if (m.req.restore) begin
        final_q.push_back('{due: cycle + 2,
                            final_rec: '{ch: m.req.ch, buf_id: cmds[m.req.tag].buf_id[0], tag: m.req.tag,
                                         retry_steps: 5'(retry_seen[m.req.tag]), fail_map: '0,
                                         soft_done: soft_plan[m.req.tag] > 0}});
      end
    end
  end

  // completion stub
  assign cmpl_sched_ready = rst_n;

  always @(posedge clk) begin
    if (rst_n && sched_cmpl_valid && cmpl_sched_ready) begin
      int t;
      t = int'(sched_cmpl_done.tag);
      cmpl_log.push_back('{tag: t, status: int'(sched_cmpl_done.status), cycle: cycle});
      if (!cmds[t].active) begin
        fail($sformatf("completion of inactive tag %0d", t));
      end
      cmds[t].cmpl_status = int'(sched_cmpl_done.status);
      cmds[t].cmpl_cycle = cycle;
      mark_final(t);
      if (cmds[t].opclass == CLS_PROGRAM && cmds[t].buf_id >= 0
          && buf_owner[cmds[t].lun / LUNS_PER_CH][cmds[t].buf_id] == t) begin
        buf_owner[cmds[t].lun / LUNS_PER_CH][cmds[t].buf_id] = -1;
      end
    end
  end

  // intake
  task automatic enqueue(input int tag, input pnf_opclass_e opclass, input int ch, input int ce, input int lun,
                         input int block, input int page = 0, input bit multi_plane = 1'b0);
    pnf_sched_entry_t e;
    bit accepted;
    e = '0;
    e.tag = TAG_W'(tag);
    e.opclass = opclass;
    e.lun = '{ch: CH_W'(ch), ce: CE_W'(ce), lun: lun[0]};
    e.block = BLOCK_W'(block);
    e.page = PAGE_W'(page);
    e.multi_plane = multi_plane;
    cmds[tag] = '{active: 1'b1, final_seen: 1'b0, opclass: opclass, lun: glun(ch, ce, lun), block: block,
                  seqno: next_seqno, dispatch_cycle: -1, final_cycle: -1, cmpl_status: -1,
                  cmpl_cycle: -1, epoch: -1, buf_id: -1, page: page, multi_plane: multi_plane};
    next_seqno++;

    // drive and sample on the falling edge; a ready seen there holds through the next rising edge
    if ($time % 10 != 0) @(negedge clk);
    fe_sched_entry = e;
    fe_sched_valid = 1'b1;
    accepted = 1'b0;
    while (!accepted) begin
      accepted = sched_fe_ready;
      @(negedge clk);
    end
    if (trace) $display("%0d enq tag %0d", cycle, tag);
    fe_sched_valid = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_final();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (cmds[t].active && !cmds[t].final_seen) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(input int limit = 20_000);
    int n;
    n = 0;
    // an owed restore outlives its read
    while ((!all_final() || release_q.size() > 0 || final_q.size() > 0 || retry_fifo.size() > 0
            || (|dut.restore_ce) || store_owner_ch >= 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    wait_cycles(10);
    if (n >= limit) begin
      fail("commands did not drain");
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (cmds[t].active && !cmds[t].final_seen) begin
          $display("  tag %0d class %s lun %0d block %0d dispatched %0d valid %0b head %0b marked %0b phase %0d",
                   t, cmds[t].opclass.name(), cmds[t].lun, cmds[t].block, cmds[t].dispatch_cycle,
                   dut.entry_valid[t], dut.entry_head[t], dut.entry_marked[t], dut.entry_phase[t]);
        end
      end
    end
    for (int t = 0; t < NUM_TAGS; t++) cmds[t].active = 1'b0;
  endtask

  task automatic check(input bit cond, input string msg);
    if (!cond) fail(msg);
  endtask

  task automatic reset_dut();
    fe_sched_valid = 1'b0;
    fe_sched_entry = '0;
    cfg_ch_epoch = '0;
    cfg_ch_offline = '0;
    cfg_ch_abort = '0;
    cfg_lun_clear_failed = '0;
    seq_sched_init_done = '1;
    for (int c = 0; c < NUM_CH; c++) begin
      seq_ready_force[c] = 1'b1;
      evt_stall[c] = 1'b0;
      for (int b = 0; b < 2; b++) begin
        cfg_ch_entries[c][b] = pnf_seq_default_pkg::default_entries();
        buf_owner[c][b] = -1;
      end
    end
    for (int l = 0; l < NUM_LUNS; l++) begin
      cfg_lun_limits[l] = '{suspend_limit: 3'd3, reads_per_suspend: 3'd2, bypass_limit: 4'd4};
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmds[t] = '{active: 1'b0, final_seen: 1'b0, opclass: CLS_READ, lun: 0, block: 0, seqno: 0,
                  dispatch_cycle: -1, final_cycle: -1, cmpl_status: -1, cmpl_cycle: -1, epoch: -1, buf_id: -1,
                  page: 0, multi_plane: 1'b0};
    end
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
  endtask

  initial begin
    wait_cycles(WATCHDOG);
    $display("FAIL watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

module pnf_sched_lun
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter bit ENABLED = 1'b1
) (
  input  logic clk,
  input  logic rst_n,

  // limits, work and channel view
  input  pnf_lun_limits_t cfg_limits,
  input  logic [1:0]      cfg_suspend_ok,
  input  logic [3:0]      has_work,
  input  logic            ch_buf_available,
  input  logic            ch_read_ready,
  input  logic            ch_new_read_buffer,
  input  logic            ch_stage_ready,
  input  logic            ch_staged_here,
  input  logic            ch_staged_scope,
  input  logic            ce_recovery,
  input  logic            ce_recovery_mine,
  input  logic            ce_recovery_scope,
  input  logic            restore_hold,
  input  logic            restore_ce,
  input  logic            restore_running,
  input  logic            store_grant,

  // CE mate
  input  pnf_sched_mate_t mate_in,
  output pnf_sched_mate_t mate_out,

  // updates
  input  logic              clear_failed,
  input  logic              retry_hit,
  input  logic [TAG_W-1:0]  retry_tag,
  input  logic              retry_restore,
  input  logic [RETRY_STEP_W-1:0] retry_step,
  input  logic [SLOTS_PER_PAGE-1:0] retry_mask,
  input  logic              retry_soft,
  input  logic              ev_hit,
  input  pnf_seq_evt_e      ev_kind,
  input  pnf_entry_e        ev_entry,
  input  logic [TAG_W-1:0]  ev_tag,
  input  logic              final_hit,
  input  logic [TAG_W-1:0]  final_tag,
  input  logic              commit_hit,
  input  pnf_sched_grant_t  commit_grant,
  input  logic              staged_hit,
  // a staged program has a fixed action and class
  /* verilator lint_off UNUSEDSIGNAL */
  input  pnf_sched_grant_t  staged_grant,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic              direct_hit,
  input  pnf_sched_direct_e direct_kind,
  input  logic [EPOCH_W-1:0] direct_epoch,
  input  logic              direct_scope,

  // state and decisions
  output pnf_sched_lun_t    lun_q,
  output logic              lun_free,
  output logic              lun_stageable,
  output logic              lun_reset_idle,
  output logic              lun_reset_hold,
  output logic              lun_read_ok,
  output logic              lun_suspend_ok,
  output logic              lun_suspend_wait,
  output logic              lun_parked_read,
  output logic              lun_scope_free,
  output logic              pick_request_q,
  output pnf_sched_action_e pick_action_q,
  output logic              want_reset,
  output logic              want_resume,
  output logic              want_retry,
  output logic              want_staged,
  output logic              soft_request,
  output logic              retry_withdraw,
  output logic              retry_withdraw_timeout,
  output logic [TAG_W-1:0]  suspend_tag,
  output logic [EPOCH_W-1:0] suspend_epoch,
  output logic [BLOCK_W-1:0] suspend_block,
  output logic [PAGE_W-1:0] suspend_page,
  output logic              finalize,
  output logic              pair_finalize,
  output logic              buf_free,
  output logic              buf_free_id,
  output logic              bank_release,
  output logic              bank_release_id,
  output logic              restore_owe,
  output logic              restore_end,
  output logic              restore_stopped
);

  pnf_sched_lun_t lun_d;

  // work and limits
  logic read_work;
  logic program_work;
  logic other_work;
  logic reset_work;
  logic bypass_due;
  logic read_wanted;
  logic quiet;
  logic recovery_hold;
  logic suspension_read;
  logic op_running;
  logic held_read;
  logic soft_first;
  logic store_wait;
  logic reset_due;
  logic read_buffer;
  logic suspend_room;
  logic ev_terminal;
  logic [EPOCH_W-1:0] running_epoch;

  assign read_work = has_work[GRP_READ];
  assign program_work = has_work[GRP_PROGRAM];
  assign other_work = has_work[GRP_OTHER];
  assign reset_work = has_work[GRP_RESET];
  assign bypass_due = (lun_q.consecutive_reads >= cfg_limits.bypass_limit)
                    && (program_work || other_work || ch_staged_here);
  assign read_wanted = read_work && !bypass_due;

  assign lun_reset_idle = !lun_q.resetting && !lun_q.reset_pending;

  // soft step 0 asks the soft store first, once the CE's recovery is this read's
  assign soft_first = lun_q.retry_pending && lun_q.retry_soft && (lun_q.retry_step == '0);
  assign soft_request = soft_first && ce_recovery_mine;
  assign store_wait = soft_request && !store_grant && !lun_q.seq_busy;

  // A die reset of the CE waits while a read sits between two retry steps, and
  // goes right after the next step is dispatched. It then stops that step in
  // the sequencer, so the read ends ABORTED_BY_RESET and owes its restore. A
  // read waiting for the soft store holds the reset in the same way, and its
  // soft step 0 is sent withdrawn, so that no grant goes to a read on a reset die.
  assign held_read = lun_q.own_valid && (lun_q.own_class == CLS_READ) && !lun_q.seq_busy
                   && (lun_q.own_retried || store_wait);
  assign reset_due = reset_work || lun_q.reset_pending;
  assign retry_withdraw = store_wait && (reset_due || mate_in.reset_due);
  assign retry_withdraw_timeout = lun_q.reset_pending || mate_in.reset_auto;
  // A die reset also waits while the CE's restore is in the sequencer, so that the restore is not
  // stopped and owed a second time.
  assign lun_reset_hold = held_read || mate_in.held_read || restore_running;
  // A LUN-scope retry loop holds only its own LUN. Under a target-scope loop the mate takes no new op,
  // but its running erase or program can still be suspended for a read until the loop starts.
  assign recovery_hold = ce_recovery_mine || (ce_recovery && ce_recovery_scope);
  assign quiet = !lun_q.mate_hold && lun_reset_idle && !lun_q.failed && !restore_hold;
  assign lun_free = quiet && !recovery_hold && !lun_q.own_valid && !lun_q.park_valid;
  assign lun_stageable = !lun_q.failed && lun_reset_idle && !lun_q.park_valid && !restore_hold
                       && (!lun_q.own_valid || (lun_q.own_class == CLS_READ));
  assign lun_scope_free = mate_in.free || mate_in.failed;

  // reads while the erase or program is parked
  assign suspension_read = quiet && !lun_q.own_valid && lun_q.park_valid
                         && (lun_q.park_state == PARK_PARKED)
                         && (lun_q.reads_served < cfg_limits.reads_per_suspend);
  assign lun_read_ok = lun_free || suspension_read;
  assign lun_parked_read = suspension_read;

  // the buffer kept for a waiting suspend goes to it or to a read inside a suspension
  assign read_buffer = suspension_read ? ch_buf_available : ch_new_read_buffer;

  // an erase or program in the array that a read may suspend, while neither half of a pair has ended
  assign op_running = !lun_q.half_ended
                    && (lun_q.park_valid
                        ? ((lun_q.park_state == PARK_RUNNING) && !lun_q.own_valid)
                        : (lun_q.own_valid && lun_q.seq_busy
                           && ((lun_q.own_class == CLS_PROGRAM) || (lun_q.own_class == CLS_ERASE))));
  assign running_epoch = lun_q.park_valid ? lun_q.park_epoch : lun_q.own_epoch;
  assign suspend_tag = lun_q.park_valid ? lun_q.park_tag : lun_q.own_tag;
  assign suspend_epoch = running_epoch;
  assign suspend_block = lun_q.park_valid ? lun_q.park_block : lun_q.own_block;
  assign suspend_page = lun_q.park_valid ? lun_q.park_page : lun_q.own_page;
  assign suspend_room = op_running && quiet && (lun_q.suspend_count < cfg_limits.suspend_limit)
                      && (cfg_limits.reads_per_suspend != '0) && cfg_suspend_ok[running_epoch[0]];
  assign lun_suspend_ok = suspend_room;
  assign lun_suspend_wait = suspend_room && read_wanted;

  // pick request, registered
  logic              request;
  pnf_sched_action_e action;

  always_comb begin
    request = 1'b1;
    action = ACT_READ;
    if (lun_q.failed && |has_work) begin
      action = ACT_FAIL;
    end else if (reset_work && lun_reset_idle && mate_in.reset_idle && !lun_reset_hold) begin
      action = ACT_RESET;
    end else if (read_wanted && read_buffer && lun_read_ok) begin
      // a read waits out a busy assign register rather than let a non-read pass it
      action = ACT_READ;
      request = ch_read_ready;
    end else if (read_wanted && ch_buf_available && lun_suspend_ok) begin
      action = ACT_SUSPEND;
      request = ch_read_ready;
    end else if (other_work && lun_free) begin
      action = ACT_OTHER;
    end else if (program_work && lun_stageable && ch_stage_ready) begin
      action = ACT_STAGE;
    end else begin
      request = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_request_q <= 1'b0;
      pick_action_q <= ACT_READ;
    end else begin
      pick_request_q <= request && ENABLED;
      pick_action_q <= action;
    end
  end

  // ops that the channel loads directly
  assign want_reset = lun_q.reset_pending && !lun_q.resetting && mate_in.reset_idle && !lun_reset_hold;
  assign want_resume = lun_q.park_valid && (lun_q.park_state == PARK_PARKED) && lun_reset_idle
                     && !lun_q.failed && !(lun_q.own_valid && lun_q.seq_busy) && !restore_hold
                     && (recovery_hold
                         || (!lun_q.own_valid
                             && ((lun_q.reads_served >= cfg_limits.reads_per_suspend) || !read_wanted)));
  assign want_retry = retry_withdraw
                    || (lun_q.retry_pending && lun_q.own_valid && !lun_q.seq_busy && ce_recovery_mine
                        && (!soft_first || store_grant)
                        && (ce_recovery_scope ? (!mate_in.seq_busy && !mate_in.park_valid) : !lun_q.mate_hold)
                        && !lun_q.resetting && !mate_in.resetting
                        && ((lun_reset_idle && mate_in.reset_idle) || held_read)
                        && !lun_q.park_valid && !restore_ce);
  assign want_staged = lun_free && (!ch_staged_scope || lun_scope_free)
                     && (!read_work || !read_buffer
                         || (lun_q.consecutive_reads >= cfg_limits.bypass_limit));

  // event decode
  logic ev_stopped;
  logic ev_read_family;
  logic ev_read_normal;
  logic own_match;
  logic park_match;
  logic restore_event;
  logic final_match;
  logic pair_match;
  logic pair_final_match;
  logic pair_first;
  logic retry_pair;

  assign ev_terminal = ev_kind inside {EVT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT};
  assign ev_stopped = ev_kind inside {EVT_TIMEOUT, EVT_RESET_ABORT};
  assign ev_read_family = ev_entry inside {EP_READ, EP_RETRY_READ};
  assign ev_read_normal = ev_kind == EVT_DOUT_DONE;
  assign own_match = lun_q.own_valid && (lun_q.own_tag == ev_tag);
  assign park_match = lun_q.park_valid && (lun_q.park_tag == ev_tag);

  // only the CE's restore record sends EP_RETRY_RESTORE
  assign restore_event = ev_hit && (ev_entry == EP_RETRY_RESTORE) && ev_terminal;
  assign restore_end = restore_event && (ev_kind != EVT_RESET_ABORT);
  assign restore_stopped = restore_event && (ev_kind == EVT_RESET_ABORT);
  assign final_match = final_hit && lun_q.own_valid && (lun_q.own_tag == final_tag);

  // read pair: the first event leaves the pair in the sequencer until the second
  assign pair_match = lun_q.own_valid && lun_q.own_pair_valid && (lun_q.own_pair_tag == ev_tag);
  assign pair_final_match = final_hit && lun_q.own_valid && lun_q.own_pair_valid
                          && (lun_q.own_pair_tag == final_tag);
  assign pair_first = own_match && lun_q.pair_running && lun_q.own_pair_valid;
  assign retry_pair = lun_q.own_pair_valid && (lun_q.own_pair_tag == retry_tag);

  always_comb begin
    finalize = 1'b0;
    pair_finalize = 1'b0;
    if (ev_hit && ev_read_family) begin
      finalize = own_match && (ev_stopped || (ev_read_normal && lun_q.final_early && !lun_q.retry_pending));
      pair_finalize = !own_match && pair_match && lun_q.pair_running
                    && (ev_stopped || lun_q.pair_final_early);
    end
    if (final_match && !lun_q.seq_busy && !lun_q.retry_pending) begin
      finalize = 1'b1;
    end
    if (pair_final_match && !lun_q.pair_running) begin
      pair_finalize = 1'b1;
    end
  end

  // next state
  always_comb begin
    lun_d = lun_q;
    mate_out.hold_set = 1'b0;
    mate_out.hold_release = 1'b0;
    mate_out.reset_set = 1'b0;
    mate_out.reset_clear = 1'b0;
    buf_free = 1'b0;
    buf_free_id = lun_q.own_buf;
    bank_release = 1'b0;
    bank_release_id = lun_q.reset_epoch[0];

    if (clear_failed) begin
      lun_d.failed = 1'b0;
    end

    // A request for the second half of a read pair waits until that half holds the LUN. That half has
    // run no retry step yet, so its request is never a restore.
    if (retry_hit && retry_pair) begin
      lun_d.pair_retry_pending = 1'b1;
      lun_d.pair_retry_step = retry_step;
      lun_d.pair_retry_mask = retry_mask;
      lun_d.pair_retry_soft = retry_soft;
    end else if (retry_hit && !retry_restore) begin
      lun_d.retry_pending = 1'b1;
      lun_d.retry_step = retry_step;
      lun_d.retry_mask = retry_mask;
      lun_d.retry_soft = retry_soft;
    end

    // sequencer events
    if (ev_hit) begin
      if (ev_entry == EP_RETRY_RESTORE) begin
        if (ev_kind == EVT_TIMEOUT) begin
          lun_d.reset_pending = 1'b1;
          lun_d.reset_tag = ev_tag;
        end
      end else if (ev_read_family) begin
        if (own_match && !pair_first) begin
          lun_d.seq_busy = 1'b0;
          lun_d.pair_running = 1'b0;
        end
        if (!own_match && pair_match && lun_q.pair_running) begin
          lun_d.seq_busy = 1'b0;
          lun_d.pair_running = 1'b0;
        end
        // a pair asks for one die reset, at its last event
        if ((ev_kind == EVT_TIMEOUT) && !pair_first) begin
          lun_d.reset_pending = 1'b1;
          lun_d.reset_tag = ev_tag;
        end
      end else if ((ev_entry == EP_RESET) || (ev_entry == EP_LUN_RESET)) begin
        lun_d.resetting = 1'b0;
        mate_out.reset_clear = lun_q.reset_scope;
        bank_release = ev_entry == EP_LUN_RESET;
        if (ev_kind == EVT_TIMEOUT) begin
          lun_d.failed = 1'b1;
        end
      end else if ((ev_entry == EP_SUSPEND) || (ev_entry == EP_RESUME)) begin
        if (park_match && (ev_kind == EVT_SUSPENDED)) begin
          lun_d.park_state = PARK_PARKED;
        end
        if (park_match && (ev_kind == EVT_NOT_SUSPENDED)) begin
          lun_d.park_state = PARK_FINISHING;
        end
        if (park_match && (ev_kind == EVT_RESUMED)) begin
          lun_d.park_state = PARK_RUNNING;
        end
        if (ev_kind == EVT_TIMEOUT) begin
          lun_d.reset_pending = 1'b1;
          lun_d.reset_tag = ev_tag;
        end
      end else if (ev_terminal) begin
        // the first half of a pair hands the op over to the second, whose event follows at once
        if (own_match && lun_q.own_pair_valid) begin
          lun_d.own_tag = lun_q.own_pair_tag;
          lun_d.own_buf = lun_q.own_pair_buf;
          lun_d.own_block = lun_q.own_pair_block;
          lun_d.own_pair_valid = 1'b0;
          lun_d.half_ended = 1'b1;
          buf_free = lun_q.own_class == CLS_PROGRAM;
        end else if (own_match) begin
          lun_d.own_valid = 1'b0;
          lun_d.seq_busy = 1'b0;
          mate_out.hold_release = lun_q.own_scope;
          buf_free = lun_q.own_class == CLS_PROGRAM;
        end
        if (park_match && lun_q.park_pair_valid) begin
          lun_d.park_tag = lun_q.park_pair_tag;
          lun_d.park_pair_valid = 1'b0;
          lun_d.half_ended = 1'b1;
        end else if (park_match) begin
          lun_d.park_valid = 1'b0;
          mate_out.hold_release = lun_q.park_scope;
          buf_free = lun_q.park_class == CLS_PROGRAM;
          buf_free_id = lun_q.park_buf;
        end
        if ((ev_kind == EVT_TIMEOUT) && !(own_match && lun_q.own_pair_valid)
            && !(park_match && lun_q.park_pair_valid)) begin
          lun_d.reset_pending = 1'b1;
          lun_d.reset_tag = ev_tag;
        end
      end
    end

    // rrm final that overtook the read's last event or a waiting retry step
    if (final_match && (lun_q.seq_busy || lun_q.retry_pending)) begin
      lun_d.final_early = 1'b1;
    end
    if (pair_final_match && lun_q.pair_running) begin
      lun_d.pair_final_early = 1'b1;
    end

    // a final half of a read pair leaves the LUN to the other half
    if (pair_finalize) begin
      lun_d.own_pair_valid = 1'b0;
      lun_d.pair_final_early = 1'b0;
      lun_d.pair_retry_pending = 1'b0;
    end

    if (finalize && lun_q.own_pair_valid) begin
      lun_d.own_tag = lun_q.own_pair_tag;
      lun_d.own_buf = lun_q.own_pair_buf;
      lun_d.own_block = lun_q.own_pair_block;
      lun_d.own_pair_valid = 1'b0;
      lun_d.seq_busy = lun_q.pair_running;
      lun_d.final_early = lun_d.pair_final_early;
      lun_d.own_retried = 1'b0;
      lun_d.retry_pending = lun_d.pair_retry_pending;
      lun_d.retry_step = lun_d.pair_retry_step;
      lun_d.retry_mask = lun_d.pair_retry_mask;
      lun_d.retry_soft = lun_d.pair_retry_soft;
      lun_d.pair_final_early = 1'b0;
      lun_d.pair_retry_pending = 1'b0;
    end else if (finalize) begin
      lun_d.own_valid = 1'b0;
      lun_d.seq_busy = 1'b0;
      lun_d.final_early = 1'b0;
      lun_d.retry_pending = 1'b0;
      lun_d.own_retried = 1'b0;
      mate_out.hold_release = lun_q.own_scope;
    end

    // pick commit
    if (commit_hit) begin
      unique case (commit_grant.action)
        ACT_READ, ACT_OTHER, ACT_SUSPEND: begin
          // The commit lands a clock after its decision, so the op it parks is taken after this
          // clock's events. An op that has just ended is not parked, or its park would never end.
          if ((commit_grant.action == ACT_SUSPEND) && !lun_q.park_valid && lun_d.own_valid) begin
            lun_d.park_valid = 1'b1;
            lun_d.park_tag = lun_d.own_tag;
            lun_d.park_pair_valid = lun_d.own_pair_valid;
            lun_d.park_pair_tag = lun_d.own_pair_tag;
            lun_d.park_class = lun_d.own_class;
            lun_d.park_scope = lun_d.own_scope;
            lun_d.park_epoch = lun_d.own_epoch;
            lun_d.park_buf = lun_d.own_buf;
            lun_d.park_block = lun_d.own_block;
            lun_d.park_page = lun_d.own_page;
          end
          lun_d.own_valid = 1'b1;
          lun_d.own_tag = commit_grant.tag;
          lun_d.own_pair_valid = commit_grant.pair_valid;
          lun_d.own_pair_tag = commit_grant.pair_tag;
          lun_d.own_pair_buf = commit_grant.pair_buf;
          lun_d.own_pair_block = commit_grant.pair_block;
          lun_d.pair_running = commit_grant.pair_valid && (commit_grant.opclass == CLS_READ);
          lun_d.pair_final_early = 1'b0;
          lun_d.pair_retry_pending = 1'b0;
          lun_d.own_class = commit_grant.opclass;
          lun_d.own_scope = commit_grant.scope;
          lun_d.own_epoch = commit_grant.epoch;
          lun_d.own_buf = commit_grant.buf_id;
          lun_d.own_block = commit_grant.block;
          lun_d.own_page = commit_grant.page;
          lun_d.own_scramble = commit_grant.scramble;
          lun_d.own_retried = 1'b0;
          lun_d.seq_busy = 1'b1;
          lun_d.final_early = 1'b0;
          mate_out.hold_set = commit_grant.scope;
          if (commit_grant.action == ACT_OTHER) begin
            lun_d.consecutive_reads = '0;
            lun_d.suspend_count = '0;
            lun_d.half_ended = 1'b0;
          end else if (lun_q.consecutive_reads != 4'hf) begin
            lun_d.consecutive_reads = lun_q.consecutive_reads + 4'd1;
          end
          if (commit_grant.action == ACT_SUSPEND) begin
            lun_d.park_state = PARK_SUSPENDING;
            lun_d.suspend_count = lun_q.suspend_count + 3'd1;
            lun_d.reads_served = 3'd1;
          end else if (commit_grant.action == ACT_READ && lun_q.park_valid) begin
            lun_d.reads_served = lun_q.reads_served + 3'd1;
          end
        end
        ACT_RESET: begin
          lun_d.resetting = 1'b1;
          lun_d.reset_scope = commit_grant.scope;
          mate_out.reset_set = commit_grant.scope;
        end
        default: ;
      endcase
    end

    // staged program dispatch
    if (staged_hit) begin
      lun_d.own_valid = 1'b1;
      lun_d.own_tag = staged_grant.tag;
      lun_d.own_pair_valid = staged_grant.pair_valid;
      lun_d.own_pair_tag = staged_grant.pair_tag;
      lun_d.own_pair_buf = staged_grant.pair_buf;
      lun_d.own_pair_block = staged_grant.pair_block;
      lun_d.pair_running = 1'b0;
      lun_d.own_class = CLS_PROGRAM;
      lun_d.own_scope = staged_grant.scope;
      lun_d.own_epoch = staged_grant.epoch;
      lun_d.own_buf = staged_grant.buf_id;
      lun_d.own_block = staged_grant.block;
      lun_d.own_page = staged_grant.page;
      lun_d.own_scramble = staged_grant.scramble;
      lun_d.own_retried = 1'b0;
      lun_d.seq_busy = 1'b1;
      lun_d.final_early = 1'b0;
      lun_d.consecutive_reads = '0;
      lun_d.suspend_count = '0;
      lun_d.half_ended = 1'b0;
      mate_out.hold_set = staged_grant.scope;
    end

    // die reset, restore, resume and retry dispatch
    if (direct_hit) begin
      unique case (direct_kind)
        DIR_RESET: begin
          lun_d.reset_pending = 1'b0;
          lun_d.resetting = 1'b1;
          lun_d.reset_epoch = direct_epoch;
          lun_d.reset_scope = direct_scope;
          mate_out.reset_set = direct_scope;
        end
        DIR_RESUME: begin
          lun_d.park_state = PARK_RESUMING;
        end
        DIR_RETRY: begin
          lun_d.retry_pending = 1'b0;
          lun_d.seq_busy = 1'b1;
          // a withdrawn step runs no bus cycle, so it owes no restore of its own
          lun_d.own_retried = lun_q.own_retried || !retry_withdraw;
        end
        default: ;
      endcase
    end

    // held or reset by the CE mate
    if (mate_in.hold_release) begin
      lun_d.mate_hold = 1'b0;
    end
    if (mate_in.hold_set) begin
      lun_d.mate_hold = 1'b1;
    end
    if (mate_in.reset_clear) begin
      lun_d.resetting = 1'b0;
    end
    if (mate_in.reset_set) begin
      lun_d.resetting = 1'b1;
    end
  end

  // The restore that ends a retry loop, or that a stopped retry step leaves behind, is owed from this
  // clock and handed to the CE's restore record. A reset can stop a step whose slots have all been
  // decoded, after pnf_rrm has already asked for the restore, and then no second one is owed.
  assign restore_owe = lun_q.own_valid && (lun_q.own_class == CLS_READ) && !restore_ce
                     && ((retry_hit && retry_restore && !retry_pair && (lun_q.own_tag == retry_tag))
                         || (ev_hit && ev_read_family && own_match && ev_stopped && lun_q.own_retried));

  assign mate_out.free = lun_free;
  assign mate_out.failed = lun_q.failed;
  assign mate_out.seq_busy = lun_q.seq_busy;
  assign mate_out.park_valid = lun_q.park_valid;
  assign mate_out.reset_idle = lun_reset_idle;
  assign mate_out.resetting = lun_q.resetting;
  assign mate_out.held_read = held_read;
  assign mate_out.reset_due = reset_due;
  assign mate_out.reset_auto = lun_q.reset_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lun_q <= '0;
    end else begin
      lun_q <= lun_d;
    end
  end

endmodule

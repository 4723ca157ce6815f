module pnf_sched_progress_chk
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  parameter int unsigned NUM_CE = RING_NUM_CE,
  localparam int unsigned RETIRE_CLOCKS = NUM_CH + 4,
  localparam int unsigned PICK_CLOCKS = 8 * NUM_CE * (NUM_CH + 4) + 2,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH,
  localparam int unsigned LUN_IDX_W = $clog2(NUM_LUNS)
) (
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic             enq_valid,
  input logic [TAG_W-1:0] enq_tag,
  input logic             retire_valid,
  input logic [TAG_W-1:0] retire_tag,

  input logic             set_valid,
  input logic [TAG_W-1:0] set_tag,
  input pnf_sched_phase_e set_phase,
  input logic             pair_set_valid,
  input logic [TAG_W-1:0] pair_set_tag,
  input logic             take_valid,
  input logic [GLUN_W-1:0] take_lun,
  input pnf_sched_group_e take_group,
  input logic             run_valid,
  input logic [TAG_W-1:0] run_tag,
  input logic             run_pair_valid,
  input logic [TAG_W-1:0] run_pair_tag,

  input logic             [NUM_TAGS-1:0]             entry_valid,
  input logic             [NUM_TAGS-1:0]             entry_head,
  input logic             [NUM_TAGS-1:0]             entry_marked,
  input pnf_sched_phase_e [NUM_TAGS-1:0]             entry_phase,
  input pnf_opclass_e     [NUM_TAGS-1:0]             entry_class,
  input logic             [NUM_TAGS-1:0][GLUN_W-1:0] entry_lun,

  input logic        [NUM_CH-1:0] sched_seq_valid,
  input logic        [NUM_CH-1:0] seq_sched_ready,
  // only the tag, pair and entry of an op are followed
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_seq_op_t [NUM_CH-1:0] sched_seq_op,
  /* verilator lint_on UNUSEDSIGNAL */

  input logic         [NUM_CH-1:0] seq_sched_evt_valid,
  input logic         [NUM_CH-1:0] sched_seq_evt_ready,
  // only the tag, kind and entry of an event are followed
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_seq_evt_t [NUM_CH-1:0] seq_sched_evt,
  /* verilator lint_on UNUSEDSIGNAL */

  input logic             rrm_sched_retry_valid,
  input logic             sched_rrm_retry_ready,
  // only the tag of a retry is followed
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_retry_req_t   rrm_sched_retry,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic             rrm_sched_final_valid,
  input logic             sched_rrm_final_ready,
  // only the tag of a final result is followed
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_read_final_t  rrm_sched_final,
  /* verilator lint_on UNUSEDSIGNAL */

  // what a pick of a waiting head needs, and what may cancel it
  input logic [NUM_LUNS-1:0]  lun_free,
  input logic [NUM_LUNS-1:0]  lun_scope_free,
  input logic [NUM_LUNS-1:0]  clear_failed,
  input logic [NUM_CH-1:0]    ch_busy,
  input logic [NUM_CH-1:0]    ch_init_done,
  input logic [NUM_CH-1:0]    new_read_buffer,
  // only the valid and ready flags of a staged program are read
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_sched_staged_t [NUM_CH-1:0] staged,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NUM_CH-1:0]    mark_ch,
  input logic [NUM_CH-1:0]    epoch_moved,
  input logic                 assign_valid,
  input logic                 commit_valid,
  input logic [LUN_IDX_W-1:0] commit_lun,
  input logic                 event_pending,
  input logic                 retry_strobe,
  input logic                 release_strobe,
  input logic                 dmover_staged_valid,
  input logic                 dmover_release_valid,
  input logic                 cmpl_ready
);

  function automatic logic command_entry(input pnf_entry_e entry);
    return entry inside {EP_READ, EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_READ_STATUS, EP_FEATURE, EP_RESET};
  endfunction

  function automatic logic read_entry(input pnf_entry_e entry);
    return entry inside {EP_READ, EP_RETRY_READ, EP_RETRY_RESTORE};
  endfunction

  // per tag: accepted, committed to run, sent to the sequencer, and what keeps a read from ending
  logic [NUM_TAGS-1:0]                 accepted_q;
  logic [NUM_TAGS-1:0]                 committed_q;
  logic [NUM_TAGS-1:0]                 dispatched_q;
  logic [NUM_TAGS-1:0]                 final_q;
  logic [NUM_TAGS-1:0][2:0]            outstanding_q;
  logic [NUM_TAGS-1:0]                 owed_q;
  logic [NUM_TAGS-1:0][TAG_W:0]        wait_q;
  logic [NUM_TAGS-1:0][TAG_W:0]        passed_q;
  logic [NUM_TAGS-1:0]                 eligible;
  logic [NUM_TAGS-1:0]                 command_sent;
  logic [NUM_TAGS-1:0]                 command_again;
  logic [NUM_TAGS-1:0]                 ended;

  always_comb begin
    command_sent = '0;
    command_again = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (sched_seq_valid[c] && seq_sched_ready[c] && command_entry(sched_seq_op[c].entry)) begin
        command_again[sched_seq_op[c].tag] = !committed_q[sched_seq_op[c].tag]
                                           || dispatched_q[sched_seq_op[c].tag];
        command_sent[sched_seq_op[c].tag] = 1'b1;
        if (sched_seq_op[c].pair_valid) begin
          command_again[sched_seq_op[c].pair_tag] = !committed_q[sched_seq_op[c].pair_tag]
                                                  || dispatched_q[sched_seq_op[c].pair_tag];
          command_sent[sched_seq_op[c].pair_tag] = 1'b1;
        end
      end
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      eligible[t] = entry_valid[t] && entry_head[t] && !entry_marked[t] && (entry_phase[t] == PH_QUEUED);
    end
  end

  // a command ends at its terminal event, and a read at its final record once nothing of it is left
  // in the sequencer
  always_comb begin
    ended = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (seq_sched_evt_valid[c] && sched_seq_evt_ready[c] && !read_entry(
          seq_sched_evt[c].entry
        ) && command_entry(
          seq_sched_evt[c].entry
        ) && (seq_sched_evt[c].kind inside {EVT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT})) begin
        ended[seq_sched_evt[c].tag] = 1'b1;
      end
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (final_q[t] && (outstanding_q[t] == '0)) begin
        ended[t] = 1'b1;
      end
    end
  end

  // clocks that an eligible head waits on a free LUN, CE mate and channel with no commit on its LUN, while
  // nothing reaches the scheduler that could cancel a pick
  // A staged program that still waits for its data, and back-pressure from the completion unit, also stop
  // the count. Past the bypass limit a read waits for a queued program, which cannot stage until the staged
  // one has its data or, when marked, has been dropped through the completion register.
  logic                         quiet;
  logic [NUM_TAGS-1:0]          pick_ready;
  logic [NUM_TAGS-1:0][9:0]     pick_wait_q;

  assign quiet = !(|seq_sched_evt_valid) && !rrm_sched_final_valid && !rrm_sched_retry_valid
               && !dmover_staged_valid && !dmover_release_valid && !event_pending && !retry_strobe
               && !release_strobe && !(|mark_ch) && !(|epoch_moved) && !(|clear_failed) && cmpl_ready;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [LUN_IDX_W-1:0] lun;
      int unsigned          ch;
      lun = entry_lun[t][LUN_IDX_W-1:0];
      ch = int'(entry_lun[t]) / LUNS_PER_CH;
      pick_ready[t] = eligible[t] && lun_free[lun] && lun_scope_free[lun] && !ch_busy[ch] && ch_init_done[ch]
                    && !assign_valid && !(staged[ch].valid && !staged[ch].ready)
                    && (!(entry_class[t] inside {CLS_READ, CLS_PROGRAM}) || new_read_buffer[ch])
                    && ((entry_class[t] != CLS_PROGRAM) || !staged[ch].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_wait_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (pick_ready[t] && quiet && !(commit_valid && (commit_lun == entry_lun[t][LUN_IDX_W-1:0]))) begin
          pick_wait_q[t] <= pick_wait_q[t] + 1'b1;
        end else begin
          pick_wait_q[t] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      committed_q <= '0;
      dispatched_q <= '0;
      final_q <= '0;
      outstanding_q <= '0;
      owed_q <= '0;
      wait_q <= '0;
      passed_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        logic [2:0] outstanding;

        if (enq_valid && (enq_tag == TAG_W'(t))) begin
          accepted_q[t] <= 1'b1;
          committed_q[t] <= 1'b0;
          dispatched_q[t] <= 1'b0;
          final_q[t] <= 1'b0;
        end else if (retire_valid && (retire_tag == TAG_W'(t))) begin
          accepted_q[t] <= 1'b0;
        end
        if ((set_valid && (set_tag == TAG_W'(t)) && (set_phase == PH_RUNNING))
            || (pair_set_valid && (pair_set_tag == TAG_W'(t)) && (set_phase == PH_RUNNING))
            || (run_valid && (run_tag == TAG_W'(t)))
            || (run_valid && run_pair_valid && (run_pair_tag == TAG_W'(t)))) begin
          committed_q[t] <= 1'b1;
        end
        if (command_sent[t]) begin
          dispatched_q[t] <= 1'b1;
        end
        if (rrm_sched_final_valid && sched_rrm_final_ready && (rrm_sched_final.tag == TAG_W'(t))) begin
          final_q[t] <= 1'b1;
        end

        // read ops of the tag in the sequencer, and its retry requests not yet sent
        outstanding = outstanding_q[t];
        for (int c = 0; c < NUM_CH; c++) begin
          if (sched_seq_valid[c] && seq_sched_ready[c] && read_entry(
              sched_seq_op[c].entry
            ) && ((sched_seq_op[c].tag == TAG_W'(t)) ||
                  (sched_seq_op[c].pair_valid && (sched_seq_op[c].pair_tag == TAG_W'(t))))) begin
            outstanding = outstanding + 3'd1;
            if (sched_seq_op[c].entry != EP_READ) begin
              outstanding = outstanding - 3'd1;
            end
          end
          if (seq_sched_evt_valid[c] && sched_seq_evt_ready[c] && read_entry(
              seq_sched_evt[c].entry
            ) && (seq_sched_evt[c].tag == TAG_W'(t)) &&
              (((seq_sched_evt[c].entry == EP_RETRY_RESTORE) && (seq_sched_evt[c].kind == EVT_DONE))
               || (seq_sched_evt[c].kind inside {EVT_DOUT_DONE, EVT_TIMEOUT, EVT_RESET_ABORT})) &&
              (outstanding != '0)) begin
            outstanding = outstanding - 3'd1;
          end
        end
        if (rrm_sched_retry_valid && sched_rrm_retry_ready && (rrm_sched_retry.tag == TAG_W'(t))) begin
          outstanding = outstanding + 3'd1;
        end
        outstanding_q[t] <= (enq_valid && (enq_tag == TAG_W'(t))) ? '0 : outstanding;

        // clocks from the end of a command to its retire
        if (retire_valid && (retire_tag == TAG_W'(t))) begin
          owed_q[t] <= 1'b0;
          wait_q[t] <= '0;
        end else if (owed_q[t]) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end else if (ended[t] && accepted_q[t]) begin
          owed_q[t] <= 1'b1;
        end

        // commits of other entries of the LUN and group while the entry stays eligible
        if (!eligible[t]) begin
          passed_q[t] <= '0;
        end else if (take_valid && set_valid && (set_tag != TAG_W'(t)) && (take_lun == entry_lun[t])
                     && (take_group == group_of(
            entry_class[t]
          ))) begin
          passed_q[t] <= passed_q[t] + 1'b1;
        end
      end
    end
  end

  a_command_once :
  assert property (@(posedge clk) disable iff (!rst_n) command_again == '0)
  else $error("a command went to a sequencer without its commit, or a second time");

  a_committed_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid && committed_q[retire_tag] |-> dispatched_q[retire_tag])
  else $error("tag %0d retired after its commit without reaching a sequencer", retire_tag);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> accepted_q[retire_tag])
  else $error("tag %0d retired without being in the scheduler", retire_tag);

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
    a_retire_soon :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[t] < (TAG_W + 1)'(RETIRE_CLOCKS))
    else $error("tag %0d has not retired %0d clocks after its end", t, RETIRE_CLOCKS);

    a_pick_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[t] < (TAG_W + 1)'(NUM_TAGS))
    else $error("tag %0d passed over by %0d commits while eligible", t, passed_q[t]);

    a_pick_soon :
    assert property (@(posedge clk) disable iff (!rst_n) pick_wait_q[t] < 10'(PICK_CLOCKS))
    else
      $error(
        "tag %0d waited %0d quiet clocks on a free LUN without a commit there", t, PICK_CLOCKS
      );
  end

endmodule

bind pnf_sched pnf_sched_progress_chk #(
  .NUM_CH  (NUM_CH),
  .NUM_TAGS(NUM_TAGS),
  .NUM_CE  (NUM_CE)
) u_progress_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .enq_valid            (enq_valid),
  .enq_tag              (fe_sched_entry.tag),
  .retire_valid         (retire_valid),
  .retire_tag           (retire_tag),
  .set_valid            (set_valid),
  .set_tag              (set_tag),
  .set_phase            (set_phase),
  .pair_set_valid       (pair_set_valid),
  .pair_set_tag         (pair_set_tag),
  .take_valid           (take_valid),
  .take_lun             (take_lun),
  .take_group           (take_group),
  .run_valid            (run_valid),
  .run_tag              (run_tag),
  .run_pair_valid       (run_pair_valid),
  .run_pair_tag         (run_pair_tag),
  .entry_valid          (entry_valid),
  .entry_head           (entry_head),
  .entry_marked         (entry_marked),
  .entry_phase          (entry_phase),
  .entry_class          (entry_class),
  .entry_lun            (entry_lun),
  .sched_seq_valid      (sched_seq_valid),
  .seq_sched_ready      (seq_sched_ready),
  .sched_seq_op         (sched_seq_op),
  .seq_sched_evt_valid  (seq_sched_evt_valid),
  .sched_seq_evt_ready  (sched_seq_evt_ready),
  .seq_sched_evt        (seq_sched_evt),
  .rrm_sched_retry_valid(rrm_sched_retry_valid),
  .sched_rrm_retry_ready(sched_rrm_retry_ready),
  .rrm_sched_retry      (rrm_sched_retry),
  .rrm_sched_final_valid(rrm_sched_final_valid),
  .sched_rrm_final_ready(sched_rrm_final_ready),
  .rrm_sched_final      (rrm_sched_final),
  .lun_free             (lun_free),
  .lun_scope_free       (lun_scope_free),
  .clear_failed         (cfg_lun_clear_failed),
  .ch_busy              (ch_busy),
  .ch_init_done         (seq_sched_init_done),
  .new_read_buffer      (new_read_buffer),
  .staged               (staged_q),
  .mark_ch              (mark_ch),
  .epoch_moved          (moved),
  .assign_valid         (assign_valid_q),
  .commit_valid         (commit_valid_q),
  .commit_lun           (commit_lun_q),
  .event_pending        (event_pending),
  .retry_strobe         (retry_valid_q),
  .release_strobe       (release_valid_q),
  .dmover_staged_valid  (dmover_sched_staged_valid),
  .dmover_release_valid (dmover_sched_release_valid),
  .cmpl_ready           (cmpl_sched_ready)
);

module pnf_sched_chk
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input logic clk,
  // reset also gates the assertions, which lint reads as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic [TAG_W-1:0] enq_tag,

  input logic        [NUM_CH-1:0] sched_seq_valid,
  input logic        [NUM_CH-1:0] seq_sched_ready,
  input pnf_seq_op_t [NUM_CH-1:0] sched_seq_op,

  input logic            sched_dmover_assign_valid,
  input logic            dmover_sched_assign_ready,
  input pnf_buf_assign_t sched_dmover_assign,
  input logic            dmover_sched_release_valid,
  input logic            sched_dmover_release_ready,
  input logic [CH_W-1:0] release_ch,
  input logic            release_buf,

  input logic      sched_cmpl_valid,
  input logic      cmpl_sched_ready,
  input pnf_done_t sched_cmpl_done,

  input logic                         enq_valid,
  input logic [NUM_TAGS-1:0]          entry_valid,
  input logic [NUM_TAGS-1:0]          entry_head,
  input logic [NUM_TAGS-1:0]          entry_marked,
  input logic [NUM_TAGS-1:0][GLUN_W-1:0]  entry_lun,
  input logic [NUM_TAGS-1:0][BLOCK_W-1:0] entry_block,
  input pnf_opclass_e [NUM_TAGS-1:0]      entry_class,
  input pnf_sched_phase_e [NUM_TAGS-1:0]  entry_phase,
  input logic                         set_valid,
  input logic [TAG_W-1:0]             set_tag,
  input logic                         take_valid,
  input logic [GLUN_W-1:0]            take_lun,
  input pnf_sched_group_e             take_group,
  input logic                         retire_valid,
  input logic [TAG_W-1:0]             retire_tag,
  input pnf_sched_lun_t [NUM_LUNS-1:0] lun_q,
  input logic [NUM_LUNS-1:0]          restore_owe,
  input logic [NUM_LUNS-1:0]          restore_ce,
  input logic [NUM_LUNS/2-1:0]        recovery_scope_q,
  input logic [NUM_LUNS/2-1:0]        recovery_q,
  input logic [NUM_LUNS/2-1:0]        recovery_lun_q,
  input logic [NUM_LUNS-1:0][3:0]     lun_has_work,
  input logic [NUM_LUNS-1:0]          lun_finalize,
  input logic [NUM_LUNS-1:0]          soft_request,
  input logic [NUM_LUNS-1:0]          retry_withdraw,
  input logic [NUM_CH-1:0]            direct_valid,
  input pnf_sched_direct_e [NUM_CH-1:0] direct_kind,
  input logic [NUM_CH-1:0][CLUN_W-1:0] direct_clun,
  input logic [NUM_CH-1:0][BUFS_PER_CH-1:0] sched_soft_req,
  input logic [NUM_CH-1:0][BUFS_PER_CH-1:0] soft_sched_grant,
  input logic [NUM_CH-1:0][BUFS_PER_CH-1:0] buf_busy_q,
  input pnf_sched_staged_t [NUM_CH-1:0] staged_q,
  input logic [NUM_CH-1:0][1:0][TAG_W+1:0] bank_count_q,
  input logic [NUM_CH-1:0]            sched_cfg_sweep_busy
);

  // handshakes hold their payload
  for (genvar c = 0; c < NUM_CH; c++) begin : g_op
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && !seq_sched_ready[c] |=> sched_seq_valid[c] && $stable(
      sched_seq_op[c]
    ))
    else $error("op %0d dropped or changed before it was taken", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dmover_assign_valid && !dmover_sched_assign_ready
      |=> sched_dmover_assign_valid && $stable(
    sched_dmover_assign
  ))
  else $error("assign dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
    sched_cmpl_valid && !cmpl_sched_ready |=> sched_cmpl_valid && $stable(
    sched_cmpl_done
  ))
  else $error("completion dropped or changed before it was taken");

  // intake never lands on a live entry
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> !entry_valid[enq_tag])
  else $error("enqueue of tag %0d onto a live entry", enq_tag);

  // only heads leave the queue, and a marked entry only through the sweep
  assert property (@(posedge clk) disable iff (!rst_n)
    set_valid && entry_phase[set_tag] == PH_QUEUED |-> entry_head[set_tag] && !entry_marked[set_tag])
  else $error("tag %0d left the queue while not an unmarked head", set_tag);

  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> entry_valid[retire_tag])
  else $error("retire of free tag %0d", retire_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid && entry_marked[retire_tag] |-> entry_head[retire_tag])
  else $error("marked tag %0d retired behind its chain", retire_tag);

  // sweep busy follows the marked entries of the channel, whatever the offline level
  for (genvar c = 0; c < NUM_CH; c++) begin : g_sweep
    logic [NUM_TAGS-1:0] marked_here;

    for (genvar i = 0; i < NUM_TAGS; i++) begin : g_one
      assign marked_here[i] = entry_valid[i] && entry_marked[i]
                            && (entry_lun[i][GLUN_W-1-:CH_W] == CH_W'(c));
    end

    assert property (@(posedge clk) disable iff (!rst_n) sched_cfg_sweep_busy[c] == (|marked_here))
    else $error("sweep busy of channel %0d disagrees with its marked entries", c);
  end

  // per-block order: a running or staged entry has no older entry of its block
  always @(posedge clk) begin
    if (rst_n && set_valid && entry_phase[set_tag] == PH_QUEUED) begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        if (i != int'(set_tag) && entry_valid[i] && entry_phase[i] != PH_QUEUED
            && entry_class[i] != CLS_RESET && entry_class[set_tag] != CLS_RESET
            && entry_lun[i] == entry_lun[set_tag] && entry_block[i] == entry_block[set_tag]) begin
          $error("tag %0d leaves the queue while tag %0d of its block is out", set_tag, i);
        end
      end
    end
  end

  // Wait bound: a head that stays eligible is passed over by at most 255 commits of other tags of its
  // LUN and rotated group. Cancelled picks commit nothing and are not counted. A commit that lands
  // within three clocks of the head becoming eligible was picked before it and is not counted either.
  localparam int unsigned WAIT_BOUND = 255;

  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_wait
    logic       waiting;
    logic [1:0] age_q;
    logic [8:0] passed_q;

    assign waiting = entry_valid[i] && entry_head[i] && !entry_marked[i] && (entry_phase[i] == PH_QUEUED)
                   && (group_of(
      entry_class[i]
    ) != GRP_RESET);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '0;
        passed_q <= '0;
      end else if (!waiting) begin
        age_q <= '0;
        passed_q <= '0;
      end else begin
        if (age_q != 2'd3) begin
          age_q <= age_q + 2'd1;
        end
        if (take_valid && (take_lun == entry_lun[i]) && (take_group == group_of(
            entry_class[i]
          )) && (set_tag != TAG_W'(i)) && (age_q == 2'd3) && (passed_q != '1)) begin
          passed_q <= passed_q + 9'd1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) passed_q <= 9'(WAIT_BOUND))
    else $error("head %0d passed over by more than %0d commits", i, WAIT_BOUND);
  end

  // no array op to a LUN that is held
  for (genvar c = 0; c < NUM_CH; c++) begin : g_busy
    logic [GLUN_W-1:0] glun;
    assign glun = GLUN_W'(c * LUNS_PER_CH) + GLUN_W'(sched_seq_op[c].lun);
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && seq_sched_ready[c]
      && sched_seq_op[c].entry inside {EP_READ, EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_FEATURE}
      |-> lun_q[glun].own_valid && lun_q[glun].own_tag == sched_seq_op[c].tag
          && !lun_q[glun].resetting)
    else $error("op %0d to LUN %0d that it does not hold", sched_seq_op[c].tag, glun);
  end

  // a pair names the LUN's second half on the other plane, and a read or program pair both buffers
  for (genvar c = 0; c < NUM_CH; c++) begin : g_pair
    logic [GLUN_W-1:0] glun;
    assign glun = GLUN_W'(c * LUNS_PER_CH) + GLUN_W'(sched_seq_op[c].lun);
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && seq_sched_ready[c] && sched_seq_op[c].pair_valid
      && sched_seq_op[c].entry inside {EP_READ, EP_PROGRAM, EP_ERASE}
      |-> lun_q[glun].own_pair_valid && lun_q[glun].own_pair_tag == sched_seq_op[c].pair_tag
          && sched_seq_op[c].pair_block[0] != sched_seq_op[c].block[0]
          && (sched_seq_op[c].entry == EP_ERASE
              || (sched_seq_op[c].pair_buf_id != sched_seq_op[c].buf_id
                  && lun_q[glun].own_pair_buf == sched_seq_op[c].pair_buf_id)))
    else
      $error(
        "pair op of tags %0d and %0d does not match LUN %0d",
        sched_seq_op[c].tag,
        sched_seq_op[c].pair_tag,
        glun
      );
  end

  // a read or program reaches the sequencer only after the data mover has taken its buffer assignment
  logic [NUM_CH-1:0][BUFS_PER_CH-1:0]            assigned_q;
  logic [NUM_CH-1:0][BUFS_PER_CH-1:0][TAG_W-1:0] assigned_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assigned_q <= '0;
      assigned_tag_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (sched_seq_valid[c] && seq_sched_ready[c] && (sched_seq_op[c].entry inside {EP_READ, EP_PROGRAM})) begin
          assigned_q[c][sched_seq_op[c].buf_id] <= 1'b0;
          if (sched_seq_op[c].pair_valid) begin
            assigned_q[c][sched_seq_op[c].pair_buf_id] <= 1'b0;
          end
        end
      end
      if (sched_dmover_assign_valid && dmover_sched_assign_ready) begin
        assigned_q[sched_dmover_assign.ch][sched_dmover_assign.buf_id] <= 1'b1;
        assigned_tag_q[sched_dmover_assign.ch][sched_dmover_assign.buf_id] <= sched_dmover_assign.tag;
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_assign_order
    logic own_assigned;
    logic pair_assigned;

    assign own_assigned = assigned_q[c][sched_seq_op[c].buf_id]
                        && (assigned_tag_q[c][sched_seq_op[c].buf_id] == sched_seq_op[c].tag);
    assign pair_assigned = assigned_q[c][sched_seq_op[c].pair_buf_id]
                         && (assigned_tag_q[c][sched_seq_op[c].pair_buf_id] == sched_seq_op[c].pair_tag);

    a_assign_before_op:
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && seq_sched_ready[c] && (sched_seq_op[c].entry inside {EP_READ, EP_PROGRAM})
      |-> own_assigned && (!sched_seq_op[c].pair_valid || pair_assigned))
    else
      $error(
        "op of tag %0d reached the sequencer before its buffer assignment", sched_seq_op[c].tag
      );
  end

  // Suspend and resume act on the LUN's own parked op, unless it ended while they were queued. A suspend
  // committed as the first half of a pair ended names that half, while the park record has moved on to
  // the second.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_park
    logic [GLUN_W-1:0] glun;
    assign glun = GLUN_W'(c * LUNS_PER_CH) + GLUN_W'(sched_seq_op[c].lun);
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && seq_sched_ready[c] && sched_seq_op[c].entry == EP_SUSPEND
      && lun_q[glun].park_valid
      |-> (lun_q[glun].park_tag == sched_seq_op[c].tag || lun_q[glun].half_ended)
          && lun_q[glun].park_state == PARK_SUSPENDING)
    else $error("suspend of tag %0d that is not the op of LUN %0d", sched_seq_op[c].tag, glun);
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && seq_sched_ready[c] && sched_seq_op[c].entry == EP_RESUME
      && lun_q[glun].park_valid
      |-> lun_q[glun].park_tag == sched_seq_op[c].tag && lun_q[glun].park_state == PARK_RESUMING)
    else $error("resume of tag %0d that is not parked on LUN %0d", sched_seq_op[c].tag, glun);
  end

  // a CE owes at most one restore, so a record is never overwritten and its bank count never leaks
  for (genvar e = 0; e < NUM_LUNS / 2; e++) begin : g_restore
    a_restore_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      restore_owe[2*e] || restore_owe[2*e+1]
      |-> !restore_ce[2*e] && !(restore_owe[2*e] && restore_owe[2*e+1]))
    else $error("second restore owed on CE %0d", e);
  end

  // a retry step of a target-scope loop finds its CE mate with nothing in the sequencer or parked
  for (genvar c = 0; c < NUM_CH; c++) begin : g_retry_scope
    logic [GLUN_W-1:0] glun;
    assign glun = GLUN_W'(c * LUNS_PER_CH) + GLUN_W'(sched_seq_op[c].lun);
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && seq_sched_ready[c] && (sched_seq_op[c].entry == EP_RETRY_READ)
      && recovery_scope_q[glun[GLUN_W-1:1]]
      |-> !lun_q[glun ^ GLUN_W'(1)].seq_busy && !lun_q[glun ^ GLUN_W'(1)].park_valid)
    else $error("target-scope retry step of tag %0d beside a busy CE mate", sched_seq_op[c].tag);
  end

  // soft step 0 goes to the sequencer only with the store's grant for its buffer, or withdrawn
  for (genvar c = 0; c < NUM_CH; c++) begin : g_soft_grant
    a_soft_step0_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && seq_sched_ready[c] && (sched_seq_op[c].entry == EP_RETRY_READ)
      && sched_seq_op[c].soft_step && (sched_seq_op[c].retry_step == '0) && !sched_seq_op[c].withdraw
      |-> soft_sched_grant[c][sched_seq_op[c].buf_id])
    else $error("soft step 0 of tag %0d without the store's grant", sched_seq_op[c].tag);

    a_withdraw_step0 :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_valid[c] && seq_sched_ready[c] && sched_seq_op[c].withdraw
      |-> (sched_seq_op[c].entry == EP_RETRY_READ) && sched_seq_op[c].soft_step
          && (sched_seq_op[c].retry_step == '0))
    else $error("withdrawn op of tag %0d is not a soft step 0", sched_seq_op[c].tag);

    for (genvar b = 0; b < BUFS_PER_CH; b++) begin : g_buf
      logic [LUNS_PER_CH-1:0] asking;

      for (genvar k = 0; k < LUNS_PER_CH; k++) begin : g_lun
        assign asking[k] = soft_request[c*LUNS_PER_CH+k] && (lun_q[c*LUNS_PER_CH+k].own_buf == 1'(b));
      end

      a_soft_request_owner :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        asking
      ) && (sched_soft_req[c][b] == (|asking)))
      else $error("store request of buffer %0d of channel %0d not from one read", b, c);
    end
  end

  // A store request is raised only under the CE's recovery grant of its read, and falls only when its
  // soft step 0 is loaded, normal or withdrawn, or when the read is final.
  for (genvar l = 0; l < NUM_LUNS; l++) begin : g_soft_lun
    localparam int unsigned C = l / LUNS_PER_CH;
    logic step_load;
    logic reset_due;

    assign step_load = direct_valid[C] && (direct_kind[C] == DIR_RETRY)
                     && (direct_clun[C] == CLUN_W'(l % LUNS_PER_CH));
    assign reset_due = lun_has_work[l][GRP_RESET] || lun_has_work[l^1][GRP_RESET]
                     || lun_q[l].reset_pending || lun_q[l^1].reset_pending;

    a_soft_request_ce :
    assert property (@(posedge clk) disable iff (!rst_n)
      soft_request[l]
      |-> recovery_q[l/2] && (recovery_lun_q[l/2] == 1'(l % 2)) && lun_q[l].own_valid
          && (lun_q[l].own_class == CLS_READ))
    else $error("store request of LUN %0d without its CE's recovery grant", l);

    a_soft_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      soft_request[l] && !step_load && !lun_finalize[l] |=> soft_request[l])
    else $error("store request of LUN %0d dropped before its soft step 0", l);

    a_withdraw_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
      step_load && retry_withdraw[l]
      |-> reset_due && soft_request[l] && !soft_sched_grant[C][lun_q[l].own_buf] && !lun_q[l].seq_busy)
    else $error("soft step 0 of LUN %0d withdrawn with no die reset pending", l);
  end

  // only reads run beside a parked op
  for (genvar l = 0; l < NUM_LUNS; l++) begin : g_parked
    assert property (@(posedge clk) disable iff (!rst_n)
      lun_q[l].park_valid && lun_q[l].own_valid |-> lun_q[l].own_class == CLS_READ)
    else $error("LUN %0d holds a non-read beside its parked op", l);
  end

  // Staging rule. It is checked in the first clock a program's assign is offered. The LUN may take an
  // erase or program of another block later, while the program waits for its data or its dispatch. The
  // second half of a pair follows its first half at once and was staged with it, so it is not checked.
  logic              offer_q;
  logic              offer_taken_q;
  pnf_buf_assign_t   offer_record_q;
  logic              pair_second;
  logic              stage_start;
  logic [GLUN_W-1:0] stage_lun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      offer_taken_q <= 1'b0;
    end else begin
      offer_q <= sched_dmover_assign_valid;
      offer_taken_q <= sched_dmover_assign_valid && dmover_sched_assign_ready;
    end
  end

  always_ff @(posedge clk) begin
    offer_record_q <= sched_dmover_assign;
  end

  assign pair_second = offer_taken_q && offer_record_q.is_program
                     && (offer_record_q.ch == sched_dmover_assign.ch)
                     && (offer_record_q.lun == sched_dmover_assign.lun);
  assign stage_start = sched_dmover_assign_valid && sched_dmover_assign.is_program
                     && (!offer_q || offer_taken_q) && !pair_second;
  assign stage_lun = {sched_dmover_assign.ch, sched_dmover_assign.lun};

  a_stage_lun_quiet:
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_start
    |-> !lun_q[stage_lun].park_valid
        && !(lun_q[stage_lun].own_valid && (lun_q[stage_lun].own_class inside {CLS_ERASE, CLS_PROGRAM})))
  else
    $error(
      "program %0d staged while LUN %0d erases, programs or has an op suspended",
      sched_dmover_assign.tag,
      stage_lun
    );

  cover_stage_beside_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    stage_start && lun_q[stage_lun].own_valid && (lun_q[stage_lun].own_class == CLS_READ));
  cover_stage_mate_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
    stage_start
    && (lun_q[stage_lun ^ GLUN_W'(1)].park_valid
        || (lun_q[stage_lun ^ GLUN_W'(1)].own_valid
            && (lun_q[stage_lun ^ GLUN_W'(1)].own_class inside {CLS_ERASE, CLS_PROGRAM}))));

  for (genvar c = 0; c < NUM_CH; c++) begin : g_staged_busy
    logic [GLUN_W-1:0] glun;
    assign glun = GLUN_W'(c * LUNS_PER_CH) + GLUN_W'(staged_q[c].lun);
    cover_staged_lun_busy :
    cover property (@(posedge clk) disable iff (!rst_n)
      staged_q[c].valid
      && (lun_q[glun].park_valid
          || (lun_q[glun].own_valid && (lun_q[glun].own_class inside {CLS_ERASE, CLS_PROGRAM}))));
  end

  // buffers: reserved only when free, returned only when held
  assert property (@(posedge clk) disable iff (!rst_n)
    dmover_sched_release_valid && sched_dmover_release_ready
      |-> buf_busy_q[release_ch][release_buf])
  else $error("release of a free buffer");

  for (genvar c = 0; c < NUM_CH; c++) begin : g_buf
    for (genvar b = 0; b < BUFS_PER_CH; b++) begin : g_one
      assert property (@(posedge clk) disable iff (!rst_n) sched_dmover_assign_valid && !$past(
        sched_dmover_assign_valid
      ) && sched_dmover_assign.ch == c && sched_dmover_assign.buf_id == b |-> $past(
        !buf_busy_q[c][b]
      ))
      else $error("buffer %0d of channel %0d assigned while busy", b, c);
    end

    // bank counts never wrap
    for (genvar k = 0; k < 2; k++) begin : g_bank
      assert property (@(posedge clk) disable iff (!rst_n)
        bank_count_q[c][k] <= (TAG_W + 2)'(NUM_TAGS + LUNS_PER_CH))
      else $error("bank %0d count of channel %0d out of range", k, c);
    end
  end

endmodule

bind pnf_sched pnf_sched_chk #(
  .NUM_CH  (NUM_CH),
  .NUM_TAGS(NUM_TAGS)
) u_sched_chk (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .enq_tag                   (fe_sched_entry.tag),
  .sched_seq_valid           (sched_seq_valid),
  .seq_sched_ready           (seq_sched_ready),
  .sched_seq_op              (sched_seq_op),
  .sched_dmover_assign_valid (sched_dmover_assign_valid),
  .dmover_sched_assign_ready (dmover_sched_assign_ready),
  .sched_dmover_assign       (sched_dmover_assign),
  .dmover_sched_release_valid(dmover_sched_release_valid),
  .sched_dmover_release_ready(sched_dmover_release_ready),
  .release_ch                (dmover_sched_release.ch),
  .release_buf               (dmover_sched_release.buf_id),
  .sched_cmpl_valid          (sched_cmpl_valid),
  .cmpl_sched_ready          (cmpl_sched_ready),
  .sched_cmpl_done           (sched_cmpl_done),
  .enq_valid                 (enq_valid),
  .entry_valid               (entry_valid),
  .entry_head                (entry_head),
  .entry_marked              (entry_marked),
  .entry_lun                 (entry_lun),
  .entry_block               (entry_block),
  .entry_class               (entry_class),
  .entry_phase               (entry_phase),
  .set_valid                 (set_valid),
  .set_tag                   (set_tag),
  .take_valid                (take_valid),
  .take_lun                  (take_lun),
  .take_group                (take_group),
  .retire_valid              (retire_valid),
  .retire_tag                (retire_tag),
  .lun_q                     (lun_q),
  .restore_owe               (restore_owe),
  .restore_ce                (restore_ce),
  .recovery_scope_q          (recovery_scope_q),
  .recovery_q                (recovery_q),
  .recovery_lun_q            (recovery_lun_q),
  .lun_has_work              (lun_has_work),
  .lun_finalize              (lun_finalize),
  .soft_request              (soft_request),
  .retry_withdraw            (retry_withdraw),
  .direct_valid              (direct_valid),
  .direct_kind               (direct_kind),
  .direct_clun               (direct_clun),
  .sched_soft_req            (sched_soft_req),
  .soft_sched_grant          (soft_sched_grant),
  .buf_busy_q                (buf_busy_q),
  .staged_q                  (staged_q),
  .bank_count_q              (bank_count_q),
  .sched_cfg_sweep_busy      (sched_cfg_sweep_busy)
);

module pnf_sched_order_chk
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

  input logic             enq_valid,
  // only the tag, class, LUN and block of an entry are modelled
  /* verilator lint_off UNUSEDSIGNAL */
  input pnf_sched_entry_t enq_entry,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic             retire_valid,
  input logic [TAG_W-1:0] retire_tag,

  input logic             set_valid,
  input logic [TAG_W-1:0] set_tag,
  input logic             pair_set_valid,
  input logic [TAG_W-1:0] pair_set_tag,
  input logic             take_valid,
  input logic             take_pair,
  input logic [GLUN_W-1:0] take_lun,
  input pnf_sched_group_e take_group,
  input logic             run_valid,
  input logic [TAG_W-1:0] run_tag,
  input logic             run_pair_valid,
  input logic [TAG_W-1:0] run_pair_tag,

  input logic             [NUM_TAGS-1:0]    entry_valid,
  input logic             [NUM_TAGS-1:0]    entry_head,
  input logic             [NUM_TAGS-1:0]    entry_marked,
  input pnf_sched_phase_e [NUM_TAGS-1:0]    entry_phase,
  input pnf_opclass_e     [NUM_TAGS-1:0]    entry_class,
  input logic [NUM_TAGS-1:0][GLUN_W-1:0]    entry_lun,
  input logic [NUM_LUNS-1:0][3:0]           lun_has_work,
  input logic             [NUM_CH-1:0]      sched_cfg_sweep_busy,

  input logic [NUM_CH-1:0][EPOCH_W-1:0] epoch_q,
  input logic [NUM_CH-1:0][1:0][TAG_W+1:0] bank_count_q,
  input logic [NUM_CH-1:0][1:0]         sched_cfg_bank_busy
);

  // arrival model: each tag's key and the number of older entries of the same key
  logic [NUM_TAGS-1:0]              model_valid_q;
  logic [NUM_TAGS-1:0]              model_chained_q;
  logic [NUM_TAGS-1:0][GLUN_W-1:0]  model_lun_q;
  logic [NUM_TAGS-1:0][BLOCK_W-1:0] model_block_q;
  logic [NUM_TAGS-1:0][TAG_W-1:0]   model_older_q;

  logic             enq_chained;
  logic [GLUN_W-1:0] enq_lun;

  assign enq_chained = group_of(enq_entry.opclass) != GRP_RESET;
  assign enq_lun = glun_of(enq_entry.lun);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q <= '0;
      model_chained_q <= '0;
      model_older_q <= '0;
    end else begin
      if (retire_valid) begin
        model_valid_q[retire_tag] <= 1'b0;
        if (model_chained_q[retire_tag]) begin
          for (int i = 0; i < NUM_TAGS; i++) begin
            if (model_valid_q[i] && model_chained_q[i] && (i != int'(retire_tag))
                && (model_lun_q[i] == model_lun_q[retire_tag])
                && (model_block_q[i] == model_block_q[retire_tag]) && (model_older_q[i] != '0)) begin
              model_older_q[i] <= model_older_q[i] - 1'b1;
            end
          end
        end
      end
      if (enq_valid) begin
        automatic logic [TAG_W-1:0] older = '0;
        for (int i = 0; i < NUM_TAGS; i++) begin
          if (model_valid_q[i] && model_chained_q[i] && enq_chained && (model_lun_q[i] == enq_lun)
              && (model_block_q[i] == enq_entry.block)
              && !(retire_valid && (retire_tag == TAG_W'(i)))) begin
            older = older + 1'b1;
          end
        end
        model_valid_q[enq_entry.tag] <= 1'b1;
        model_chained_q[enq_entry.tag] <= enq_chained;
        model_lun_q[enq_entry.tag] <= enq_lun;
        model_block_q[enq_entry.tag] <= enq_entry.block;
        model_older_q[enq_entry.tag] <= older;
      end
    end
  end

  // expected heads, eligible work and marks
  logic [NUM_TAGS-1:0]        expected_head;
  logic [NUM_TAGS-1:0]        left_queue;
  logic [NUM_LUNS-1:0][3:0]   expected_work;
  logic [NUM_CH-1:0]          expected_sweep;

  always_comb begin
    expected_work = '0;
    expected_sweep = '0;
    for (int i = 0; i < NUM_TAGS; i++) begin
      expected_head[i] = model_valid_q[i] && (model_older_q[i] == '0);
      left_queue[i] = entry_phase[i] != PH_QUEUED;
      if (entry_valid[i] && entry_head[i] && !entry_marked[i] && (entry_phase[i] == PH_QUEUED)
          && (int'(entry_lun[i]) < NUM_LUNS)) begin
        expected_work[entry_lun[i]][group_of(entry_class[i])] = 1'b1;
      end
      if (entry_valid[i] && entry_marked[i] && (int'(entry_lun[i][GLUN_W-1-:CH_W]) < NUM_CH)) begin
        expected_sweep[entry_lun[i][GLUN_W-1-:CH_W]] = 1'b1;
      end
    end
  end

  // rules the table relies on
  a_enq_free :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> !model_valid_q[enq_entry.tag])
  else $error("tag %0d entered while still in the table", enq_entry.tag);

  a_retire_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid |-> entry_valid[retire_tag]
                     && (entry_head[retire_tag] || (entry_phase[retire_tag] != PH_QUEUED)))
  else $error("tag %0d retired while behind an older entry", retire_tag);

  a_take_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_valid |-> set_valid && (take_lun == entry_lun[set_tag])
                   && (take_group == group_of(
    entry_class[set_tag]
  )) && (take_pair == pair_set_valid))
  else $error("eligible count taken for another entry than tag %0d", set_tag);

  a_take_only_commit :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> take_valid);

  // an entry leaves the queue once, so no tag is dispatched twice
  a_dispatch_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_valid |-> entry_valid[set_tag] && (entry_phase[set_tag] == PH_QUEUED))
  else $error("tag %0d dispatched again", set_tag);

  a_pair_partner :
  assert property (@(posedge clk) disable iff (!rst_n)
    pair_set_valid |-> set_valid && (pair_set_tag != set_tag) && entry_valid[pair_set_tag]
                       && entry_head[pair_set_tag] && !entry_marked[pair_set_tag]
                       && (entry_phase[pair_set_tag] == PH_QUEUED)
                       && (entry_class[pair_set_tag] == entry_class[set_tag])
                       && (entry_lun[pair_set_tag] == entry_lun[set_tag]))
  else $error("pair partner %0d of tag %0d is not an eligible head", pair_set_tag, set_tag);

  a_run_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_valid |-> entry_valid[run_tag] && (entry_phase[run_tag] == PH_STAGED)
                  && (!run_pair_valid || (entry_valid[run_pair_tag]
                                          && (entry_phase[run_pair_tag] == PH_STAGED))))
  else $error("tag %0d run without being staged", run_tag);

  // the table holds exactly the accepted tags, and an entry is a head exactly when it is the oldest
  // of its block
  a_table_exact :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid == model_valid_q)
  else $error("table entries differ from the accepted tags");

  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_head & entry_valid) == expected_head)
  else $error("chain head differs from the oldest entry of its block");

  a_queue_heads :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entry_valid & ~entry_head & left_queue) == '0)
  else $error("an entry behind an older one of its block has left the queue");

  // eligible counts name exactly the luns and groups with eligible work
  a_work_exact :
  assert property (@(posedge clk) disable iff (!rst_n) lun_has_work == expected_work)
  else $error("eligible counters disagree with the table");

  a_sweep_exact :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cfg_sweep_busy == expected_sweep);

  // A bank's count rises only for the epoch that the channel's epoch register held one or two clocks
  // earlier, and the bank reads busy from the clock that register moves, so a commit never finds a
  // shadow bank that an op is about to use.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_bank
    for (genvar b = 0; b < 2; b++) begin : g_one
      a_busy_rises_active :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
        |bank_count_q[c][b]
      ) |-> $past(
        epoch_q[c][0]
      ) == 1'(b) || $past(
        epoch_q[c][0], 2
      ) == 1'(b))
      else $error("bank %0d of channel %0d counted while it was the shadow bank", b, c);
      a_old_bank_busy :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
        epoch_q[c][0]
      ) == 1'(b) && epoch_q[c][0] != 1'(b) |-> sched_cfg_bank_busy[c][b])
      else $error("bank %0d of channel %0d read free in the clock its epoch moved away", b, c);
    end
  end

endmodule

bind pnf_sched pnf_sched_order_chk #(
  .NUM_CH  (NUM_CH),
  .NUM_TAGS(NUM_TAGS)
) u_order_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .enq_valid           (enq_valid),
  .enq_entry           (fe_sched_entry),
  .retire_valid        (retire_valid),
  .retire_tag          (retire_tag),
  .set_valid           (set_valid),
  .set_tag             (set_tag),
  .pair_set_valid      (pair_set_valid),
  .pair_set_tag        (pair_set_tag),
  .take_valid          (take_valid),
  .take_pair           (take_pair),
  .take_lun            (take_lun),
  .take_group          (take_group),
  .run_valid           (run_valid),
  .run_tag             (run_tag),
  .run_pair_valid      (run_pair_valid),
  .run_pair_tag        (run_pair_tag),
  .entry_valid         (entry_valid),
  .entry_head          (entry_head),
  .entry_marked        (entry_marked),
  .entry_phase         (entry_phase),
  .entry_class         (entry_class),
  .entry_lun           (entry_lun),
  .lun_has_work        (lun_has_work),
  .sched_cfg_sweep_busy(sched_cfg_sweep_busy),
  .epoch_q             (epoch_q),
  .bank_count_q        (bank_count_q),
  .sched_cfg_bank_busy (sched_cfg_bank_busy)
);

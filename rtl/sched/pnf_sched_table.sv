module pnf_sched_table
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input  logic clk,
  input  logic rst_n,

  // enqueue, the payload fields go to the payload memory instead
  input  logic             enq_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  pnf_sched_entry_t enq_entry,
  /* verilator lint_on UNUSEDSIGNAL */

  // retire, at most one a clock
  input  logic             retire_valid,
  input  logic [TAG_W-1:0] retire_tag,

  // phase change of one entry
  input  logic             set_valid,
  input  logic [TAG_W-1:0] set_tag,
  input  pnf_sched_phase_e set_phase,
  input  logic             set_bank,

  // second half of a multi-plane pair, taken with the first
  input  logic             pair_set_valid,
  input  logic [TAG_W-1:0] pair_set_tag,
  input  pnf_sched_phase_e pair_set_phase,

  // a pick commit takes its entries off the eligible count of its LUN and group
  input  logic             take_valid,
  input  logic             take_pair,
  input  logic [GLUN_W-1:0] take_lun,
  input  pnf_sched_group_e take_group,

  // a staged program, and its second half, go to the sequencer
  input  logic             run_valid,
  input  logic [TAG_W-1:0] run_tag,
  input  logic             run_pair_valid,
  input  logic [TAG_W-1:0] run_pair_tag,

  // abort and offline
  input  logic [NUM_CH-1:0] mark_ch,

  // lun cam of the pick pipeline
  input  logic                    query_valid,
  input  logic [GLUN_W-1:0]       query_lun,
  input  logic [3:0]              query_groups,
  input  logic [TAG_W-1:0]        query_pointer,
  output logic [NUM_TAGS-1:0]     query_match,
  output logic [NUM_TAGS-1:0]     query_upper,
  output logic [1:0][NUM_TAGS-1:0] query_pair,

  // entry state
  output logic             [NUM_TAGS-1:0] entry_valid,
  output logic             [NUM_TAGS-1:0] entry_head,
  output logic             [NUM_TAGS-1:0] entry_marked,
  output logic             [NUM_TAGS-1:0] entry_counted,
  output logic             [NUM_TAGS-1:0] entry_bank,
  output logic             [NUM_TAGS-1:0] entry_multi_plane,
  output pnf_sched_phase_e [NUM_TAGS-1:0] entry_phase,
  output pnf_opclass_e     [NUM_TAGS-1:0] entry_class,
  output logic [NUM_TAGS-1:0][GLUN_W-1:0]  entry_lun,
  output logic [NUM_TAGS-1:0][BLOCK_W-1:0] entry_block,

  // eligible work per LUN
  output logic [NUM_LUNS-1:0][3:0] lun_has_work,

  // sweep
  output logic [NUM_TAGS-1:0] sweep_candidates,
  output logic [NUM_CH-1:0]   sweep_busy
);

  logic [NUM_TAGS-1:0]            tail_q;
  logic [NUM_TAGS-1:0]            has_next_q;
  logic [NUM_TAGS-1:0][TAG_W-1:0] next_q;

  logic [MAX_CH-1:0] mark_any_ch;

  assign mark_any_ch = MAX_CH'(mark_ch);

  // enqueue cam
  logic [GLUN_W-1:0]   enq_lun;
  pnf_sched_group_e    enq_group;
  logic                enq_chained;
  logic                enq_marked;
  logic [NUM_TAGS-1:0] tail_match;
  logic [NUM_TAGS-1:0] retire_onehot;
  logic [NUM_TAGS-1:0] enq_onehot;
  logic [NUM_TAGS-1:0] set_onehot;
  logic [NUM_TAGS-1:0] pair_set_onehot;
  logic [NUM_TAGS-1:0] run_onehot;
  logic [NUM_TAGS-1:0] release_onehot;
  logic [NUM_TAGS-1:0] link_onehot;
  logic [NUM_TAGS-1:0] marked_next;
  logic                enq_head;

  assign enq_lun = glun_of(enq_entry.lun);
  assign enq_group = group_of(enq_entry.opclass);
  assign enq_chained = enq_group != GRP_RESET;
  assign enq_marked = mark_any_ch[enq_entry.lun.ch];

  // retire
  logic [TAG_W-1:0]  retire_next;
  logic              retire_releases;
  logic              retire_eligible;
  pnf_sched_group_e  successor_group;
  pnf_sched_group_e  retire_group;
  logic [GLUN_W-1:0] retire_lun;
  logic              successor_marked;

  assign retire_next = next_q[retire_tag];
  assign retire_lun = entry_lun[retire_tag];
  assign retire_releases = retire_valid & has_next_q[retire_tag];
  assign retire_eligible = retire_valid & entry_head[retire_tag] & ~entry_marked[retire_tag]
                         & (entry_phase[retire_tag] == PH_QUEUED);
  assign successor_group = group_of(entry_class[retire_next]);
  assign retire_group = group_of(entry_class[retire_tag]);
  assign successor_marked = entry_marked[retire_next];

  // a tail that retires in this clock is not linked to, so the new entry is a head
  assign link_onehot = (enq_valid & enq_chained) ? (tail_match & ~retire_onehot) : '0;
  assign enq_head = ~|link_onehot;

  // entries
  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_entry
    logic entry_mark;

    assign tail_match[i] = entry_valid[i] & tail_q[i] & (entry_lun[i] == enq_lun)
                         & (entry_block[i] == enq_entry.block);
    assign retire_onehot[i] = retire_valid & (retire_tag == TAG_W'(i));
    assign enq_onehot[i] = enq_valid & (enq_entry.tag == TAG_W'(i));
    assign set_onehot[i] = set_valid & (set_tag == TAG_W'(i));
    assign pair_set_onehot[i] = pair_set_valid & (pair_set_tag == TAG_W'(i));
    assign run_onehot[i] = (run_valid & (run_tag == TAG_W'(i))) | (run_pair_valid & (run_pair_tag == TAG_W'(i)));
    assign release_onehot[i] = retire_releases & (retire_next == TAG_W'(i));
    // an entry whose take is being written counts as dispatched
    assign entry_mark = entry_valid[i] & (entry_phase[i] != PH_RUNNING) & ~set_onehot[i] & ~pair_set_onehot[i]
                      & mark_any_ch[entry_lun[i][GLUN_W-1-:CH_W]];
    assign marked_next[i] = enq_onehot[i] ? enq_marked
                          : (entry_valid[i] & ~retire_onehot[i] & (entry_marked[i] | entry_mark));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[i] <= 1'b0;
        entry_head[i] <= 1'b0;
        entry_marked[i] <= 1'b0;
        entry_counted[i] <= 1'b0;
        tail_q[i] <= 1'b0;
        has_next_q[i] <= 1'b0;
      end else if (enq_onehot[i]) begin
        entry_valid[i] <= 1'b1;
        entry_head[i] <= enq_head;
        entry_marked[i] <= enq_marked;
        entry_counted[i] <= 1'b0;
        tail_q[i] <= enq_chained;
        has_next_q[i] <= 1'b0;
      end else if (retire_onehot[i]) begin
        entry_valid[i] <= 1'b0;
        entry_head[i] <= 1'b0;
        entry_marked[i] <= 1'b0;
        entry_counted[i] <= 1'b0;
        tail_q[i] <= 1'b0;
        has_next_q[i] <= 1'b0;
      end else begin
        if (link_onehot[i]) begin
          tail_q[i] <= 1'b0;
          has_next_q[i] <= 1'b1;
        end
        if (release_onehot[i]) begin
          entry_head[i] <= 1'b1;
        end
        if (entry_mark) begin
          entry_marked[i] <= 1'b1;
        end
        if ((set_onehot[i] && set_phase != PH_QUEUED) || pair_set_onehot[i]) begin
          entry_counted[i] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_phase[i] <= PH_QUEUED;
      end else if (enq_onehot[i]) begin
        entry_phase[i] <= PH_QUEUED;
      end else if (set_onehot[i]) begin
        entry_phase[i] <= set_phase;
      end else if (pair_set_onehot[i]) begin
        entry_phase[i] <= pair_set_phase;
      end else if (run_onehot[i]) begin
        entry_phase[i] <= PH_RUNNING;
      end
    end

    // entry fields need no reset, valid guards them
    always_ff @(posedge clk) begin
      if (link_onehot[i]) begin
        next_q[i] <= enq_entry.tag;
      end
      if (enq_onehot[i]) begin
        entry_class[i] <= enq_entry.opclass;
        entry_lun[i] <= enq_lun;
        entry_block[i] <= enq_entry.block;
        entry_multi_plane[i] <= enq_entry.multi_plane;
      end
      if (set_onehot[i] || pair_set_onehot[i]) begin
        entry_bank[i] <= set_bank;
      end
    end

    // pick cam, registered, with the matches at or above the rotation pointer
    logic query_hit;
    logic query_above;
    logic query_pairable;

    // an entry with a take or a retire being written is in flight and never matches
    assign query_hit = query_valid & entry_valid[i] & entry_head[i] & ~entry_marked[i]
                     & (entry_phase[i] == PH_QUEUED) & (entry_lun[i] == query_lun)
                     & query_groups[group_of(entry_class[i])]
                     & ~retire_onehot[i] & ~set_onehot[i] & ~pair_set_onehot[i];

    // a group holds one pairable class, so the group filter of the hit already matches the kind
    assign query_pairable = query_hit & entry_multi_plane[i]
                          & (entry_class[i] inside {CLS_READ, CLS_PROGRAM, CLS_ERASE});

    if (i == 0) begin : g_first
      assign query_above = query_pointer == '0;
    end else if (i == NUM_TAGS - 1) begin : g_last
      assign query_above = 1'b1;
    end else begin : g_rest
      assign query_above = TAG_W'(i) >= query_pointer;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        query_match[i] <= 1'b0;
        query_upper[i] <= 1'b0;
        query_pair[0][i] <= 1'b0;
        query_pair[1][i] <= 1'b0;
      end else begin
        query_match[i] <= query_hit;
        query_upper[i] <= query_hit & query_above;
        query_pair[0][i] <= query_pairable & ~entry_block[i][0];
        query_pair[1][i] <= query_pairable & entry_block[i][0];
      end
    end

    // sweep candidates, registered
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_candidates[i] <= 1'b0;
      end else begin
        sweep_candidates[i] <= entry_valid[i] & entry_head[i] & entry_marked[i] & ~retire_onehot[i]
                             & ~set_onehot[i] & ~pair_set_onehot[i] & (entry_phase[i] == PH_QUEUED);
      end
    end
  end

  // eligible counters
  // Only a pick commit takes a queued entry, and its LUN and group come from
  // the pick's own registers, so the lookups of the phase port stay off the
  // counters.
  for (genvar l = 0; l < NUM_LUNS; l++) begin : g_count
    logic enq_here;
    logic release_here;
    logic take_here;
    logic pair_here;
    logic retire_here;

    assign enq_here = enq_valid && enq_head && !enq_marked && (enq_lun == GLUN_W'(l));
    assign release_here = retire_releases && !successor_marked && (retire_lun == GLUN_W'(l));
    assign take_here = take_valid && (take_lun == GLUN_W'(l));
    assign pair_here = take_pair && (take_lun == GLUN_W'(l));
    assign retire_here = retire_eligible && (retire_lun == GLUN_W'(l));

    for (genvar g = 0; g < 4; g++) begin : g_group
      logic [COUNT_W-1:0] count_q;
      logic               add_enq;
      logic               add_release;
      logic               sub_take;
      logic               sub_pair;
      logic               sub_retire;

      assign add_enq = enq_here && (enq_group == pnf_sched_group_e'(g));
      assign add_release = release_here && (successor_group == pnf_sched_group_e'(g));
      assign sub_take = take_here && (take_group == pnf_sched_group_e'(g));
      assign sub_pair = pair_here && (take_group == pnf_sched_group_e'(g));
      assign sub_retire = retire_here && (retire_group == pnf_sched_group_e'(g));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (mark_ch[l / LUNS_PER_CH]) begin
          count_q <= '0;
        end else if (add_enq || add_release || sub_take || sub_pair || sub_retire) begin
          count_q <= count_q + COUNT_W'(add_enq) + COUNT_W'(add_release)
                   - COUNT_W'(sub_take) - COUNT_W'(sub_pair) - COUNT_W'(sub_retire);
        end
      end

      assign lun_has_work[l][g] = |count_q;
    end
  end

  // sweep busy flags, registered from the next marks
  for (genvar c = 0; c < NUM_CH; c++) begin : g_sweep
    logic [NUM_TAGS-1:0] marked_here;

    for (genvar i = 0; i < NUM_TAGS; i++) begin : g_one
      logic [CH_W-1:0] channel;

      assign channel = enq_onehot[i] ? enq_entry.lun.ch : entry_lun[i][GLUN_W-1-:CH_W];
      assign marked_here[i] = marked_next[i] & (channel == CH_W'(c));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_busy[c] <= 1'b0;
      end else begin
        sweep_busy[c] <= |marked_here;
      end
    end
  end

endmodule

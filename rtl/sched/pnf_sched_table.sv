module pnf_sched_table
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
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

  // abort and offline
  input  logic [NUM_CH-1:0] mark_ch,

  // lun cam of the pick pipeline
  input  logic                    query_valid,
  input  logic [GLUN_W-1:0]       query_lun,
  input  logic [3:0]              query_groups,
  output logic [NUM_TAGS-1:0]     query_match,

  // entry state
  output logic             [NUM_TAGS-1:0] entry_valid,
  output logic             [NUM_TAGS-1:0] entry_head,
  output logic             [NUM_TAGS-1:0] entry_marked,
  output logic             [NUM_TAGS-1:0] entry_counted,
  output logic             [NUM_TAGS-1:0] entry_bank,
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

  logic [NUM_TAGS-1:0]              tail_q;
  logic [NUM_TAGS-1:0]              has_next_q;
  logic [NUM_TAGS-1:0][TAG_W-1:0]   next_q;
  logic [NUM_LUNS-1:0][3:0][COUNT_W-1:0] count_q;

  logic [MAX_CH-1:0] mark_any_ch;

  assign mark_any_ch = MAX_CH'(mark_ch);

  // enqueue cam
  logic [GLUN_W-1:0]    enq_lun;
  pnf_sched_group_e     enq_group;
  logic                 enq_chained;
  logic                 enq_marked;
  logic [NUM_TAGS-1:0]  tail_match;
  logic [NUM_TAGS-1:0]  retire_onehot;
  logic [NUM_TAGS-1:0]  link_onehot;
  logic                 enq_head;

  assign enq_lun = glun_of(enq_entry.lun);
  assign enq_group = group_of(enq_entry.opclass);
  assign enq_chained = enq_group != GRP_RESET;
  assign enq_marked = mark_any_ch[enq_entry.lun.ch];

  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      tail_match[i] = entry_valid[i] & tail_q[i] & (entry_lun[i] == enq_lun)
                    & (entry_block[i] == enq_entry.block);
      retire_onehot[i] = retire_valid & (retire_tag == TAG_W'(i));
    end
  end

  // a tail that retires in this clock is not linked to, so the new entry is a head
  assign link_onehot = (enq_valid & enq_chained) ? (tail_match & ~retire_onehot) : '0;
  assign enq_head = ~|link_onehot;

  // retire
  logic [TAG_W-1:0]  retire_next;
  logic              retire_releases;
  logic              retire_eligible;
  pnf_sched_group_e  successor_group;
  logic [GLUN_W-1:0] retire_lun;

  assign retire_next = next_q[retire_tag];
  assign retire_lun = entry_lun[retire_tag];
  assign retire_releases = retire_valid & has_next_q[retire_tag];
  assign retire_eligible = retire_valid & entry_head[retire_tag] & ~entry_marked[retire_tag]
                         & (entry_phase[retire_tag] == PH_QUEUED);
  assign successor_group = group_of(entry_class[retire_next]);

  // entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_head <= '0;
      entry_marked <= '0;
      entry_counted <= '0;
      tail_q <= '0;
      has_next_q <= '0;
    end else begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        if (retire_onehot[i]) begin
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
          if (retire_releases && retire_next == TAG_W'(i)) begin
            entry_head[i] <= 1'b1;
          end
          if (entry_valid[i] && entry_phase[i] != PH_RUNNING && mark_any_ch[entry_lun[i][GLUN_W-1-:CH_W]]) begin
            entry_marked[i] <= 1'b1;
          end
          if (set_valid && set_tag == TAG_W'(i) && set_phase != PH_QUEUED) begin
            entry_counted[i] <= 1'b1;
          end
        end
      end
      if (enq_valid) begin
        entry_valid[enq_entry.tag] <= 1'b1;
        entry_head[enq_entry.tag] <= enq_head;
        entry_marked[enq_entry.tag] <= enq_marked;
        entry_counted[enq_entry.tag] <= 1'b0;
        tail_q[enq_entry.tag] <= enq_chained;
        has_next_q[enq_entry.tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_phase <= '{default: PH_QUEUED};
    end else begin
      if (set_valid) begin
        entry_phase[set_tag] <= set_phase;
      end
      if (enq_valid) begin
        entry_phase[enq_entry.tag] <= PH_QUEUED;
      end
    end
  end

  // entry fields need no reset, valid guards them
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      if (link_onehot[i]) begin
        next_q[i] <= enq_entry.tag;
      end
    end
    if (enq_valid) begin
      entry_class[enq_entry.tag] <= enq_entry.opclass;
      entry_lun[enq_entry.tag] <= enq_lun;
      entry_block[enq_entry.tag] <= enq_entry.block;
    end
    if (set_valid) begin
      entry_bank[set_tag] <= set_bank;
    end
  end

  // eligible counters
  logic [GLUN_W-1:0] set_lun;
  pnf_sched_group_e set_group;
  logic set_takes;

  assign set_lun = entry_lun[set_tag];
  assign set_group = group_of(entry_class[set_tag]);
  assign set_takes = set_valid & (entry_phase[set_tag] == PH_QUEUED) & (set_phase != PH_QUEUED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LUNS; l++) begin
        for (int g = 0; g < 4; g++) begin
          logic add_enq;
          logic add_release;
          logic sub_take;
          logic sub_retire;
          add_enq = enq_valid && enq_head && !enq_marked && enq_lun == GLUN_W'(l) && enq_group == pnf_sched_group_e'(g);
          add_release = retire_releases && !entry_marked[retire_next] && retire_lun == GLUN_W'(l)
                      && successor_group == pnf_sched_group_e'(g);
          sub_take = set_takes && set_lun == GLUN_W'(l) && set_group == pnf_sched_group_e'(g);
          sub_retire = retire_eligible && retire_lun == GLUN_W'(l)
                     && group_of(entry_class[retire_tag]) == pnf_sched_group_e'(g);
          if (mark_ch[l / LUNS_PER_CH]) begin
            count_q[l][g] <= '0;
          end else if (add_enq || add_release || sub_take || sub_retire) begin
            count_q[l][g] <= count_q[l][g] + COUNT_W'(add_enq) + COUNT_W'(add_release)
                           - COUNT_W'(sub_take) - COUNT_W'(sub_retire);
          end
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LUNS; l++) begin
      for (int g = 0; g < 4; g++) begin
        lun_has_work[l][g] = |count_q[l][g];
      end
    end
  end

  // pick cam, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_match <= '0;
    end else begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        query_match[i] <= query_valid & entry_valid[i] & entry_head[i] & ~entry_marked[i]
                        & (entry_phase[i] == PH_QUEUED) & (entry_lun[i] == query_lun)
                        & query_groups[group_of(entry_class[i])];
      end
    end
  end

  // sweep candidates and busy flags, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_candidates <= '0;
      sweep_busy <= '0;
    end else begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        sweep_candidates[i] <= entry_valid[i] & entry_head[i] & entry_marked[i] & ~retire_onehot[i]
                             & (entry_phase[i] == PH_QUEUED);
      end
      for (int c = 0; c < NUM_CH; c++) begin
        logic any;
        any = 1'b0;
        for (int i = 0; i < NUM_TAGS; i++) begin
          any |= entry_valid[i] & entry_marked[i] & (entry_lun[i][GLUN_W-1-:CH_W] == CH_W'(c));
        end
        sweep_busy[c] <= any | mark_ch[c];
      end
    end
  end

endmodule

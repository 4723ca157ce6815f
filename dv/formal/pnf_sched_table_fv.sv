module pnf_sched_table_fv
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned FV_TAGS = 4,
  localparam int unsigned FV_TAG_W = $clog2(FV_TAGS + 1),
  localparam int unsigned FV_LUNS = 2
) (
  input logic clk,
  input logic rst_n,

  input logic                enq_valid,
  input logic [FV_TAG_W-1:0] enq_tag_in,
  input pnf_opclass_e        enq_class,
  input logic                enq_lun,
  input logic                enq_block,
  input logic                enq_multi_plane,

  input logic                retire_valid,
  input logic [FV_TAG_W-1:0] retire_tag_in,

  input logic                set_valid,
  input logic [FV_TAG_W-1:0] set_tag_in,
  input logic                set_stage,
  input logic                set_bank,
  input logic                pair_valid,
  input logic [FV_TAG_W-1:0] pair_tag_in,

  input logic                run_valid,
  input logic [FV_TAG_W-1:0] run_tag_in,
  input logic                run_pair_valid,
  input logic [FV_TAG_W-1:0] run_pair_tag_in,

  input logic mark,

  input logic                query_valid,
  input logic                query_lun,
  input logic [3:0]          query_groups,
  input logic [FV_TAG_W-1:0] query_pointer_in
);

  localparam int unsigned NUM_LUNS = LUNS_PER_CH;

  // tag inputs folded onto the tags in use, so the other entries are never written
  logic [FV_TAG_W-1:0] enq_tag;
  logic [FV_TAG_W-1:0] retire_tag;
  logic [FV_TAG_W-1:0] set_tag;
  logic [FV_TAG_W-1:0] pair_tag;
  logic [FV_TAG_W-1:0] run_tag;
  logic [FV_TAG_W-1:0] run_pair_tag;
  logic [FV_TAG_W-1:0] query_pointer;

  function automatic logic [FV_TAG_W-1:0] fold(input logic [FV_TAG_W-1:0] tag);
    return (tag < FV_TAG_W'(FV_TAGS)) ? tag : FV_TAG_W'(FV_TAGS - 1);
  endfunction

  assign enq_tag = fold(enq_tag_in);
  assign retire_tag = fold(retire_tag_in);
  assign set_tag = fold(set_tag_in);
  assign pair_tag = fold(pair_tag_in);
  assign run_tag = fold(run_tag_in);
  assign run_pair_tag = fold(run_pair_tag_in);
  assign query_pointer = fold(query_pointer_in);

  // one reset clock, then free running
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // tags, luns and blocks held to the small size by wiring
  pnf_sched_entry_t enq_entry;

  always_comb begin
    enq_entry = '0;
    enq_entry.tag = TAG_W'(enq_tag);
    enq_entry.opclass = enq_class;
    enq_entry.lun.lun = enq_lun;
    enq_entry.block = BLOCK_W'(enq_block);
    enq_entry.multi_plane = enq_multi_plane;
  end

  logic             [NUM_TAGS-1:0]   entry_valid;
  logic             [NUM_TAGS-1:0]   entry_head;
  logic             [NUM_TAGS-1:0]   entry_marked;
  logic             [NUM_TAGS-1:0]   entry_counted;
  logic             [NUM_TAGS-1:0]   entry_bank;
  logic             [NUM_TAGS-1:0]   entry_multi_plane;
  pnf_sched_phase_e [NUM_TAGS-1:0]   entry_phase;
  pnf_opclass_e     [NUM_TAGS-1:0]   entry_class;
  logic [NUM_TAGS-1:0][GLUN_W-1:0]   entry_lun;
  logic [NUM_TAGS-1:0][BLOCK_W-1:0]  entry_block;
  logic [NUM_LUNS-1:0][3:0]          lun_has_work;
  logic             [NUM_TAGS-1:0]   sweep_candidates;
  logic             [0:0]            sweep_busy;
  logic             [NUM_TAGS-1:0]   query_match;
  logic             [NUM_TAGS-1:0]   query_upper;
  logic [1:0]       [NUM_TAGS-1:0]   query_pair;

  // the commit takes its own entry off the count, as the pick stage does
  pnf_opclass_e     set_class;
  logic             take_valid;
  logic             take_pair;
  logic [GLUN_W-1:0] take_lun;
  pnf_sched_group_e take_group;

  assign set_class = entry_class[set_tag];
  assign take_valid = set_valid;
  assign take_pair = set_valid && pair_valid;
  assign take_lun = entry_lun[set_tag];
  assign take_group = group_of(set_class);

  pnf_sched_table #(
    .NUM_CH(1)
  ) u_table (
    .clk              (clk),
    .rst_n            (rst_n),
    .enq_valid        (enq_valid),
    .enq_entry        (enq_entry),
    .retire_valid     (retire_valid),
    .retire_tag       (TAG_W'(retire_tag)),
    .set_valid        (set_valid),
    .set_tag          (TAG_W'(set_tag)),
    .set_phase        (set_stage ? PH_STAGED : PH_RUNNING),
    .set_bank         (set_bank),
    .pair_set_valid   (set_valid && pair_valid),
    .pair_set_tag     (TAG_W'(pair_tag)),
    .pair_set_phase   (set_stage ? PH_STAGED : PH_RUNNING),
    .take_valid       (take_valid),
    .take_pair        (take_pair),
    .take_lun         (take_lun),
    .take_group       (take_group),
    .run_valid        (run_valid),
    .run_tag          (TAG_W'(run_tag)),
    .run_pair_valid   (run_valid && run_pair_valid),
    .run_pair_tag     (TAG_W'(run_pair_tag)),
    .mark_ch          (mark),
    .query_valid      (query_valid),
    .query_lun        (GLUN_W'(query_lun)),
    .query_groups     (query_groups),
    .query_pointer    (TAG_W'(query_pointer)),
    .query_match      (query_match),
    .query_upper      (query_upper),
    .query_pair       (query_pair),
    .entry_valid      (entry_valid),
    .entry_head       (entry_head),
    .entry_marked     (entry_marked),
    .entry_counted    (entry_counted),
    .entry_bank       (entry_bank),
    .entry_multi_plane(entry_multi_plane),
    .entry_phase      (entry_phase),
    .entry_class      (entry_class),
    .entry_lun        (entry_lun),
    .entry_block      (entry_block),
    .lun_has_work     (lun_has_work),
    .sweep_candidates (sweep_candidates),
    .sweep_busy       (sweep_busy)
  );

  // arrival model: own copy of each key and the number of older entries of the same key
  logic [FV_TAGS-1:0]          model_valid_q;
  logic [FV_TAGS-1:0]          model_chained_q;
  logic [FV_TAGS-1:0]          model_lun_q;
  logic [FV_TAGS-1:0]          model_block_q;
  pnf_sched_group_e            model_group_q [FV_TAGS];
  logic [FV_TAGS-1:0][FV_TAG_W:0] model_older_q;

  logic             enq_chained;
  logic [FV_TAG_W:0] enq_older;
  logic             retire_chained;

  assign enq_chained = group_of(enq_class) != GRP_RESET;
  assign retire_chained = model_chained_q[retire_tag];

  always_comb begin
    enq_older = '0;
    for (int i = 0; i < FV_TAGS; i++) begin
      if (model_valid_q[i] && model_chained_q[i] && enq_chained && (model_lun_q[i] == enq_lun)
          && (model_block_q[i] == enq_block) && !(retire_valid && (retire_tag == FV_TAG_W'(i)))) begin
        enq_older = enq_older + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q <= '0;
      model_chained_q <= '0;
      model_lun_q <= '0;
      model_block_q <= '0;
      model_older_q <= '0;
      for (int i = 0; i < FV_TAGS; i++) begin
        model_group_q[i] <= GRP_READ;
      end
    end else begin
      for (int i = 0; i < FV_TAGS; i++) begin
        if (enq_valid && (enq_tag == FV_TAG_W'(i))) begin
          model_valid_q[i] <= 1'b1;
          model_chained_q[i] <= enq_chained;
          model_lun_q[i] <= enq_lun;
          model_block_q[i] <= enq_block;
          model_group_q[i] <= group_of(enq_class);
          model_older_q[i] <= enq_older;
        end else if (retire_valid && (retire_tag == FV_TAG_W'(i))) begin
          model_valid_q[i] <= 1'b0;
        end else if (retire_valid && retire_chained && model_chained_q[i]
                     && (model_lun_q[i] == model_lun_q[retire_tag])
                     && (model_block_q[i] == model_block_q[retire_tag])
                     && (model_older_q[i] != '0)) begin
          model_older_q[i] <= model_older_q[i] - 1'b1;
        end
      end
    end
  end

  // interface rules of the scheduler around its table
  always_comb begin
    if (rst_n) begin
      assume (!enq_valid || !model_valid_q[enq_tag]);
      assume (enq_class inside {CLS_READ, CLS_PROGRAM, CLS_ERASE, CLS_READ_ID, CLS_STATUS, CLS_RESET,
                                CLS_FEATURE});

      // only a final entry retires, and only a head can have run or been swept
      assume (!retire_valid || (entry_valid[retire_tag]
                                && (entry_head[retire_tag] || (entry_phase[retire_tag] != PH_QUEUED))));

      // a commit takes an unmarked queued head, and a pair partner of the same lun and group
      assume (!set_valid || (entry_valid[set_tag] && entry_head[set_tag] && !entry_marked[set_tag]
                             && (entry_phase[set_tag] == PH_QUEUED)));
      assume (!(set_valid && set_stage) || (set_class == CLS_PROGRAM));
      assume (!(set_valid && pair_valid) || ((pair_tag != set_tag) && entry_valid[pair_tag]
                                             && entry_head[pair_tag] && !entry_marked[pair_tag]
                                             && (entry_phase[pair_tag] == PH_QUEUED)
                                             && (entry_class[pair_tag] == set_class)
                                             && (entry_lun[pair_tag] == entry_lun[set_tag])
                                             && (set_class inside {CLS_READ, CLS_PROGRAM, CLS_ERASE})));
      assume (!(retire_valid && set_valid) || (retire_tag != set_tag));
      assume (!(retire_valid && set_valid && pair_valid) || (retire_tag != pair_tag));

      // a staged program, and its second half, start running
      assume (!run_valid || (entry_valid[run_tag] && (entry_phase[run_tag] == PH_STAGED)));
      assume (!(run_valid && run_pair_valid) || ((run_pair_tag != run_tag)
                                                 && entry_valid[run_pair_tag]
                                                 && (entry_phase[run_pair_tag] == PH_STAGED)));
      assume (!(run_valid && set_valid) || ((run_tag != set_tag) && !(pair_valid && (run_tag == pair_tag))));
      assume (!(run_valid && retire_valid) || (run_tag != retire_tag));
      assume (!(run_valid && run_pair_valid && retire_valid) || (run_pair_tag != retire_tag));
    end
  end

  // expected eligible counts per lun and group, and the expected marks
  logic [FV_LUNS-1:0][3:0][COUNT_W-1:0] expected_count;
  logic                                 expected_sweep;

  always_comb begin
    expected_count = '0;
    expected_sweep = 1'b0;
    for (int i = 0; i < FV_TAGS; i++) begin
      if (entry_valid[i] && entry_head[i] && !entry_marked[i] && (entry_phase[i] == PH_QUEUED)) begin
        expected_count[model_lun_q[i]][model_group_q[i]] += 1'b1;
      end
      if (entry_valid[i] && entry_marked[i]) begin
        expected_sweep = 1'b1;
      end
    end
  end

  logic [FV_LUNS-1:0][3:0][COUNT_W-1:0] count_seen;

  for (genvar l = 0; l < FV_LUNS; l++) begin : g_count_seen
    for (genvar g = 0; g < 4; g++) begin : g_group
      assign count_seen[l][g] = u_table.g_count[l].g_group[g].count_q;
    end
  end

  // chain length of each entry's key
  logic [FV_TAGS-1:0][FV_TAG_W:0] key_size;
  logic [FV_TAGS-1:0][FV_TAGS-1:0] same_key;

  always_comb begin
    for (int i = 0; i < FV_TAGS; i++) begin
      key_size[i] = '0;
      for (int j = 0; j < FV_TAGS; j++) begin
        same_key[i][j] = model_valid_q[i] && model_valid_q[j] && model_chained_q[i]
                       && model_chained_q[j] && (model_lun_q[i] == model_lun_q[j])
                       && (model_block_q[i] == model_block_q[j]);
        if (same_key[i][j]) begin
          key_size[i] = key_size[i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      // the table holds exactly the accepted and not yet retired tags
      assert (entry_valid == NUM_TAGS'(model_valid_q));

      for (int i = 0; i < FV_TAGS; i++) begin
        // an entry is a head exactly when no older entry of its block is in the table
        assert (!model_valid_q[i] || (entry_head[i] == (model_older_q[i] == '0)));

        // only heads have left the queue
        assert (!model_valid_q[i] || (entry_phase[i] == PH_QUEUED) || entry_head[i]);

        // chain links, which make the two above inductive
        assert (model_valid_q[i] || !(entry_head[i] || u_table.tail_q[i] || u_table.has_next_q[i]
                                      || entry_marked[i]));
        assert (!model_valid_q[i] || model_chained_q[i] || (entry_head[i] && !u_table.tail_q[i]
                                                            && !u_table.has_next_q[i]
                                                            && (model_older_q[i] == '0)));
        assert (!(model_valid_q[i] && model_chained_q[i])
                || (u_table.tail_q[i] == (model_older_q[i] == key_size[i] - 1'b1)));
        assert (!(model_valid_q[i] && model_chained_q[i])
                || (u_table.has_next_q[i] == !u_table.tail_q[i]));
        assert (!u_table.has_next_q[i] || ((u_table.next_q[i] < TAG_W'(FV_TAGS))
                                           && same_key[i][u_table.next_q[i]]
                                           && (model_older_q[u_table.next_q[i]]
                                               == model_older_q[i] + 1'b1)));
        assert (!model_valid_q[i] || (model_older_q[i] < key_size[i]) || !model_chained_q[i]);
        for (int j = 0; j < FV_TAGS; j++) begin
          assert (!same_key[i][j] || (i == j) || (model_older_q[i] != model_older_q[j]));
        end

        // the table's copy of each key
        assert (!model_valid_q[i] || ((entry_lun[i] == GLUN_W'(model_lun_q[i]))
                                      && (entry_block[i] == BLOCK_W'(model_block_q[i]))
                                      && (group_of(entry_class[i]) == model_group_q[i])));
      end
      for (int i = FV_TAGS; i < NUM_TAGS; i++) begin
        assert (!entry_valid[i] && !entry_head[i] && !entry_marked[i]);
      end

      // eligible counts are exact, so a lun asks for work exactly when it has some
      for (int g = 0; g < 4; g++) begin
        assert (count_seen[0][g] == expected_count[0][g]);
        assert (count_seen[1][g] == expected_count[1][g]);
        assert (lun_has_work[0][g] == (expected_count[0][g] != '0));
        assert (lun_has_work[1][g] == (expected_count[1][g] != '0));
      end
      for (int l = FV_LUNS; l < NUM_LUNS; l++) begin
        assert (lun_has_work[l] == '0);
      end

      assert (sweep_busy[0] == expected_sweep);
    end
  end

  // reachability of the cases the proof is about
  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      cover ((model_valid_q == '1) && (model_older_q[FV_TAGS-1] == (FV_TAG_W + 1)'(FV_TAGS - 1)));
      cover (enq_valid && retire_valid && (model_older_q[retire_tag] == '0) && enq_chained
             && model_chained_q[retire_tag] && (model_lun_q[retire_tag] == enq_lun)
             && (model_block_q[retire_tag] == enq_block));
      cover (mark && (expected_count != '0));
    end
  end

  logic unused;
  assign unused = ^{entry_counted, entry_bank, entry_multi_plane, entry_block, sweep_candidates,
                    query_match, query_upper, query_pair};

endmodule

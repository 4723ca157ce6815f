module pnf_sched_cover
  import pnf_pkg::*;
  import pnf_sched_pkg::*;
#(
  parameter int unsigned NUM_CH = RING_NUM_CH,
  parameter int unsigned NUM_TAGS = pnf_pkg::NUM_TAGS,
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH
) (
  input logic clk,
  input logic rst_n,

  input logic             fe_sched_valid,
  input logic             sched_fe_ready,
  input pnf_sched_entry_t fe_sched_entry,

  input logic         [NUM_CH-1:0] sched_seq_valid,
  input logic         [NUM_CH-1:0] seq_sched_ready,
  input pnf_seq_op_t  [NUM_CH-1:0] sched_seq_op,
  input logic         [NUM_CH-1:0] seq_sched_evt_valid,
  input logic         [NUM_CH-1:0] sched_seq_evt_ready,
  input pnf_seq_evt_t [NUM_CH-1:0] seq_sched_evt,

  input logic            rrm_sched_retry_valid,
  input logic            sched_rrm_retry_ready,
  input pnf_retry_req_t  rrm_sched_retry,
  input logic            rrm_sched_final_valid,
  input logic            sched_rrm_final_ready,
  input pnf_read_final_t rrm_sched_final,

  input pnf_entry_table_t [NUM_CH-1:0][1:0] cfg_ch_entries,
  input logic             [NUM_CH-1:0]      cfg_ch_offline,
  input logic             [NUM_CH-1:0]      cfg_ch_abort,

  input logic             [NUM_TAGS-1:0]              entry_valid,
  input logic             [NUM_TAGS-1:0]              entry_head,
  input logic             [NUM_TAGS-1:0]              entry_marked,
  input logic             [NUM_TAGS-1:0]              entry_multi_plane,
  input pnf_sched_phase_e [NUM_TAGS-1:0]              entry_phase,
  input pnf_opclass_e     [NUM_TAGS-1:0]              entry_class,
  input logic             [NUM_TAGS-1:0][GLUN_W-1:0]  entry_lun,
  input logic             [NUM_TAGS-1:0][BLOCK_W-1:0] entry_block,
  input logic             [NUM_LUNS-1:0][3:0]         lun_has_work,
  input logic             [NUM_LUNS-1:0]              restore_running,

  input pnf_sched_lun_t    [NUM_LUNS-1:0]   lun_q,
  input logic              [NUM_LUNS/2-1:0] recovery_q,
  input logic              [NUM_LUNS/2-1:0] recovery_lun_q,
  input pnf_sched_staged_t [NUM_CH-1:0]     staged_q
);

  logic         [NUM_CH-1:0] dispatch;
  logic         [NUM_CH-1:0] event_taken;
  logic                      retry_taken;
  logic                      final_taken;
  logic                      intake;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      dispatch[c] = sched_seq_valid[c] && seq_sched_ready[c];
      event_taken[c] = seq_sched_evt_valid[c] && sched_seq_evt_ready[c];
    end
  end

  assign retry_taken = rrm_sched_retry_valid && sched_rrm_retry_ready;
  assign final_taken = rrm_sched_final_valid && sched_rrm_final_ready;
  assign intake = fe_sched_valid && sched_fe_ready;

  function automatic int unsigned glun_of(input int unsigned ch, input logic [CLUN_W-1:0] clun);
    return ch * LUNS_PER_CH + int'(clun);
  endfunction

  // tags sent as halves of a pair, with their partner and their retry requests
  logic [NUM_TAGS-1:0]            paired_q;
  logic [NUM_TAGS-1:0]            retried_q;
  logic [NUM_TAGS-1:0][TAG_W-1:0] partner_q;
  logic [NUM_TAGS-1:0][PAGE_W-1:0] page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paired_q <= '0;
      retried_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (dispatch[c] && (sched_seq_op[c].entry inside {EP_READ, EP_PROGRAM, EP_ERASE})) begin
          paired_q[sched_seq_op[c].tag] <= sched_seq_op[c].pair_valid;
          retried_q[sched_seq_op[c].tag] <= 1'b0;
          if (sched_seq_op[c].pair_valid) begin
            paired_q[sched_seq_op[c].pair_tag] <= 1'b1;
            retried_q[sched_seq_op[c].pair_tag] <= 1'b0;
          end
        end
      end
      if (retry_taken && !rrm_sched_retry.restore) begin
        retried_q[rrm_sched_retry.tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (dispatch[c] && sched_seq_op[c].pair_valid) begin
        partner_q[sched_seq_op[c].tag] <= sched_seq_op[c].pair_tag;
        partner_q[sched_seq_op[c].pair_tag] <= sched_seq_op[c].tag;
      end
    end
    if (intake) begin
      page_q[fe_sched_entry.tag] <= fe_sched_entry.page;
    end
  end

  // recovery
  for (genvar e = 0; e < NUM_LUNS / 2; e++) begin : gen_ce
    cover_retry_both_luns: cover property (@(posedge clk)
      recovery_q[e] && lun_q[2 * e + (recovery_lun_q[e] ? 0 : 1)].retry_pending);
  end

  for (genvar l = 0; l < NUM_LUNS; l++) begin : gen_lun
    logic held_read;

    assign held_read = lun_q[l].own_valid && (lun_q[l].own_class == CLS_READ) && lun_q[l].own_retried
                     && !lun_q[l].seq_busy;

    cover_retry_parked_erase: cover property (@(posedge clk)
      lun_q[l].retry_pending && lun_q[l].park_valid && lun_q[l].park_class == CLS_ERASE);
    cover_reset_between_steps: cover property (@(posedge clk)
      held_read && (lun_has_work[l][GRP_RESET] || lun_has_work[l ^ 1][GRP_RESET]));
  end

  // per channel, merged over the channels
  for (genvar c = 0; c < NUM_CH; c++) begin : gen_ch
    pnf_seq_op_t  op;
    pnf_seq_evt_t evt;
    int unsigned  first;
    logic         both_programming;
    logic         pair_running;
    logic         offline_q;
    logic         offline_rose_q;
    int unsigned  offline_queued_q;
    logic         reset_in_restore;
    logic         fair_target;
    logic         single;
    logic [4:0]   refused_q;

    assign op = sched_seq_op[c];
    assign evt = seq_sched_evt[c];
    assign first = glun_of(c, {op.lun[CLUN_W-1:1], 1'b0});
    assign both_programming = lun_q[first].own_valid && lun_q[first].seq_busy
                            && (lun_q[first].own_class == CLS_PROGRAM)
                            && lun_q[first + 1].own_valid && lun_q[first + 1].seq_busy
                            && (lun_q[first + 1].own_class == CLS_PROGRAM);

    always_comb begin
      pair_running = 1'b0;
      for (int k = 0; k < LUNS_PER_CH; k++) begin
        if (lun_q[c * LUNS_PER_CH + k].own_valid && lun_q[c * LUNS_PER_CH + k].own_pair_valid
            && lun_q[c * LUNS_PER_CH + k].seq_busy) begin
          pair_running = 1'b1;
        end
      end
    end

    // a die reset descriptor offered while a restore of its CE runs
    always_comb begin
      int unsigned base;
      base = glun_of(c, {fe_sched_entry.lun.ce, 1'b0});
      reset_in_restore = fe_sched_valid && (fe_sched_entry.lun.ch == CH_W'(c))
                       && (fe_sched_entry.opclass == CLS_RESET)
                       && (restore_running[base] || restore_running[base + 1]);
    end

    // entries of the channel in the table when it goes offline
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offline_q <= 1'b0;
        offline_rose_q <= 1'b0;
        offline_queued_q <= 0;
      end else begin
        offline_q <= cfg_ch_offline[c];
        offline_rose_q <= cfg_ch_offline[c] && !offline_q;
        if (cfg_ch_offline[c] && !offline_q) begin
          int unsigned count;
          count = 0;
          for (int t = 0; t < NUM_TAGS; t++) begin
            if (entry_valid[t] && (entry_lun[t][GLUN_W-1-:CH_W] == CH_W'(c))) begin
              count++;
            end
          end
          offline_queued_q <= count;
        end
      end
    end

    // the read with the highest tag waits as a head while another read of its LUN goes
    assign fair_target = entry_valid[NUM_TAGS-1] && entry_head[NUM_TAGS-1] && !entry_marked[NUM_TAGS-1]
                       && (entry_phase[NUM_TAGS-1] == PH_QUEUED) && (entry_class[NUM_TAGS-1] == CLS_READ)
                       && (entry_lun[NUM_TAGS-1] == GLUN_W'(glun_of(c, op.lun)));

    // a flagged command, or one with a flagged partner, sent alone: same plane, flag, page, chain
    // head and EP_MP_FIRST
    assign single = dispatch[c] && !op.pair_valid && (op.entry inside {EP_READ, EP_PROGRAM, EP_ERASE});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refused_q <= '0;
      end else begin
        refused_q <= '0;
        if (single) begin
          for (int t = 0; t < NUM_TAGS; t++) begin
            logic other;
            logic waiting;
            other = entry_valid[t] && !entry_marked[t] && (t != int'(op.tag))
                  && (entry_class[t] == entry_class[op.tag]) && (entry_lun[t] == entry_lun[op.tag]);
            waiting = entry_head[t] && (entry_phase[t] == PH_QUEUED);
            if (other && waiting && entry_multi_plane[op.tag] && entry_multi_plane[t]
                && (entry_block[t][0] == op.block[0])) begin
              refused_q[0] <= 1'b1;
            end
            if (other && waiting && (entry_block[t][0] != op.block[0])
                && (entry_multi_plane[t] != entry_multi_plane[op.tag])) begin
              refused_q[1] <= 1'b1;
            end
            if (other && waiting && entry_multi_plane[op.tag] && entry_multi_plane[t]
                && (entry_block[t][0] != op.block[0]) && (op.entry != EP_ERASE) && (page_q[t] != op.page)) begin
              refused_q[2] <= 1'b1;
            end
            if (other && !entry_head[t] && entry_multi_plane[op.tag] && entry_multi_plane[t]
                && (entry_block[t][0] != op.block[0]) && ((op.entry == EP_ERASE) || (page_q[t] == op.page))) begin
              refused_q[3] <= 1'b1;
            end
            if (other && waiting && entry_multi_plane[op.tag] && entry_multi_plane[t]
                && (entry_block[t][0] != op.block[0]) && !cfg_ch_entries[c][op.epoch[0]][EP_MP_FIRST].valid) begin
              refused_q[4] <= 1'b1;
            end
          end
        end
      end
    end

    cover_reset_both_programming: cover property (@(posedge clk)
      dispatch[c] && op.entry == EP_RESET && both_programming);
    cover_reset_in_retry_step: cover property (@(posedge clk)
      event_taken[c] && evt.kind == EVT_RESET_ABORT && evt.entry == EP_RETRY_READ);
    cover_reset_in_restore: cover property (@(posedge clk) reset_in_restore);
    cover_offline_40_queued: cover property (@(posedge clk) offline_rose_q && offline_queued_q >= 40);

    cover_pair_erase_fail_half: cover property (@(posedge clk)
      event_taken[c] && evt.kind == EVT_DONE && evt.entry == EP_ERASE && evt.status == ST_ERASE_FAIL
      && paired_q[evt.tag]);
    cover_pair_program_fail_half: cover property (@(posedge clk)
      event_taken[c] && evt.kind == EVT_DONE && evt.entry == EP_PROGRAM && evt.status == ST_PROGRAM_FAIL
      && paired_q[evt.tag]);
    cover_pair_abort_staged: cover property (@(posedge clk)
      (cfg_ch_abort[c] || cfg_ch_offline[c]) && staged_q[c].valid && staged_q[c].pair_valid);
    cover_pair_abort_running: cover property (@(posedge clk) cfg_ch_abort[c] && pair_running);

    cover_no_pair_same_plane: cover property (@(posedge clk) refused_q[0]);
    cover_no_pair_flag_off: cover property (@(posedge clk) refused_q[1]);
    cover_no_pair_page: cover property (@(posedge clk) refused_q[2]);
    cover_no_pair_not_head: cover property (@(posedge clk) refused_q[3]);
    cover_no_pair_mp_first_invalid: cover property (@(posedge clk) refused_q[4]);

    cover_fair_pick_passed_over: cover property (@(posedge clk)
      dispatch[c] && op.entry == EP_READ && op.tag != TAG_W'(NUM_TAGS - 1) && fair_target);
  end

  cover_pair_read_fail_half: cover property (@(posedge clk)
    final_taken && paired_q[rrm_sched_final.tag] && rrm_sched_final.fail_map != '0);
  cover_pair_retry_both: cover property (@(posedge clk)
    retry_taken && !rrm_sched_retry.restore && paired_q[rrm_sched_retry.tag]
    && retried_q[partner_q[rrm_sched_retry.tag]]);

endmodule

bind pnf_sched pnf_sched_cover #(
  .NUM_CH  (NUM_CH),
  .NUM_TAGS(NUM_TAGS)
) u_cover (
  .clk                  (clk),
  .rst_n                (rst_n),
  .fe_sched_valid       (fe_sched_valid),
  .sched_fe_ready       (sched_fe_ready),
  .fe_sched_entry       (fe_sched_entry),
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
  .cfg_ch_entries       (cfg_ch_entries),
  .cfg_ch_offline       (cfg_ch_offline),
  .cfg_ch_abort         (cfg_ch_abort),
  .entry_valid          (entry_valid),
  .entry_head           (entry_head),
  .entry_marked         (entry_marked),
  .entry_multi_plane    (entry_multi_plane),
  .entry_phase          (entry_phase),
  .entry_class          (entry_class),
  .entry_lun            (entry_lun),
  .entry_block          (entry_block),
  .lun_has_work         (lun_has_work),
  .restore_running      (restore_running),
  .lun_q                (lun_q),
  .recovery_q           (recovery_q),
  .recovery_lun_q       (recovery_lun_q),
  .staged_q             (staged_q)
);

module tb_pnf_rrm;
  import pnf_pkg::*;

  localparam int unsigned NUM_CH = 8;
  localparam int unsigned NUM_BUFS = NUM_CH * BUFS_PER_CH;
  localparam int unsigned READS = 3000;
  localparam int unsigned WATCHDOG = 400000;

  typedef struct {
    logic                      expect_retry;
    logic                      expect_final;
    logic                      expect_decode;
    pnf_retry_req_t            retry;
    pnf_read_final_t           final_rec;
    pnf_soft_dec_cmd_t         decode;
  } action_t;

  logic clk;
  logic rst_n;

  logic             dmover_rrm_page_valid;
  logic             rrm_dmover_page_ready;
  pnf_page_result_t dmover_rrm_page;
  logic             rrm_dmover_final_valid;
  logic             dmover_rrm_final_ready;
  pnf_read_final_t  rrm_dmover_final;
  logic             rrm_sched_retry_valid;
  logic             sched_rrm_retry_ready;
  pnf_retry_req_t   rrm_sched_retry;
  logic             rrm_sched_final_valid;
  logic             sched_rrm_final_ready;
  pnf_read_final_t  rrm_sched_final;
  logic             rrm_soft_dec_valid;
  logic             soft_rrm_dec_ready;
  pnf_soft_dec_cmd_t rrm_soft_dec;
  logic [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0] cfg_ch_retry_len;
  pnf_ldpc_cfg_t [NUM_CH-1:0][1:0] cfg_ch_ldpc;

  pnf_rrm #(
    .NUM_CH(NUM_CH)
  ) dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .dmover_rrm_page_valid (dmover_rrm_page_valid),
    .rrm_dmover_page_ready (rrm_dmover_page_ready),
    .dmover_rrm_page       (dmover_rrm_page),
    .rrm_dmover_final_valid(rrm_dmover_final_valid),
    .dmover_rrm_final_ready(dmover_rrm_final_ready),
    .rrm_dmover_final      (rrm_dmover_final),
    .rrm_sched_retry_valid (rrm_sched_retry_valid),
    .sched_rrm_retry_ready (sched_rrm_retry_ready),
    .rrm_sched_retry       (rrm_sched_retry),
    .rrm_sched_final_valid (rrm_sched_final_valid),
    .sched_rrm_final_ready (sched_rrm_final_ready),
    .rrm_sched_final       (rrm_sched_final),
    .rrm_soft_dec_valid    (rrm_soft_dec_valid),
    .soft_rrm_dec_ready    (soft_rrm_dec_ready),
    .rrm_soft_dec          (rrm_soft_dec),
    .cfg_ch_retry_len      (cfg_ch_retry_len),
    .cfg_ch_ldpc           (cfg_ch_ldpc)
  );

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned reads_started;
  int unsigned reads_finished;
  int unsigned retries_seen;
  int unsigned restores_seen;
  int unsigned table_ends_seen;
  int unsigned reads_stopped;
  logic        release_now;

  // soft loop cases
  int unsigned soft_loops;
  int unsigned soft_len_one;
  int unsigned soft_len_six;
  int unsigned soft_after_no_retry;
  int unsigned soft_failed;
  int unsigned soft_clean;
  int unsigned soft_stopped;
  int unsigned soft_off_table_ends;
  int unsigned bch_table_ends;
  int unsigned soft_most_at_once;

  // per buffer: current read and what the manager must do next
  logic [TAG_W-1:0]          buf_tag [NUM_BUFS];
  logic [CLUN_W-1:0]         buf_lun [NUM_BUFS];
  logic [EPOCH_W-1:0]        buf_epoch [NUM_BUFS];
  int unsigned               buf_step [NUM_BUFS];
  logic [SLOTS_PER_PAGE-1:0] buf_fail [NUM_BUFS];
  logic                      buf_waiting [NUM_BUFS];
  int unsigned               buf_next_page [NUM_BUFS];
  action_t                   buf_action [NUM_BUFS];
  logic                      buf_final_sched [NUM_BUFS];
  logic                      buf_final_dmover [NUM_BUFS];
  int unsigned               page_queue [$];
  logic                      buf_ldpc [NUM_BUFS];
  logic                      buf_soft [NUM_BUFS];
  logic                      buf_decoding [NUM_BUFS];
  int unsigned               buf_soft_step [NUM_BUFS];
  int unsigned               buf_soft_base [NUM_BUFS];
  logic [SLOTS_PER_PAGE-1:0] buf_soft_mask [NUM_BUFS];

  function automatic void check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void check_closed(input string when);
    check(!rrm_dmover_page_ready && !rrm_dmover_final_valid && !rrm_sched_retry_valid && !rrm_sched_final_valid
          && !rrm_soft_dec_valid, {"ready and valid outputs low ", when});
  endfunction

  // reference decision
  // A read with failed slots at the end of its retry table goes into its soft loop when it is an
  // LDPC read and its bank has a soft length. Soft step k asks for step k + 1 up to the soft
  // length, then the soft decode command, and the soft decode pass ends the loop with a restore.
  function automatic action_t decide(input pnf_page_result_t page, input int b);
    action_t action;
    int unsigned len;
    int unsigned soft_len;
    pnf_ldpc_cfg_t ldpc_cfg;
    len = cfg_ch_retry_len[page.ch][page.epoch[0]];
    ldpc_cfg = cfg_ch_ldpc[page.ch][page.epoch[0]];
    soft_len = ldpc_cfg.soft_len;
    action.retry = '0;
    action.final_rec = '0;
    action.decode = '0;
    action.expect_retry = 1'b0;
    action.expect_final = 1'b0;
    action.expect_decode = 1'b0;
    if (buf_soft[b] && buf_decoding[b]) begin
      action.expect_final = 1'b1;
      action.final_rec = '{ch: page.ch, buf_id: page.buf_id, tag: page.tag,
                           retry_steps: (RETRY_STEP_W + 1)'(buf_soft_base[b]), fail_map: page.fail_map,
                           soft_done: 1'b1};
      action.expect_retry = 1'b1;
      action.retry = '{tag: page.tag, ch: page.ch, lun: page.lun, retry_step: '0,
                       slot_mask: '0, restore: 1'b1, soft_step: 1'b0};
      buf_soft[b] = 1'b0;
    end else if (buf_soft[b] && buf_soft_step[b] < soft_len) begin
      buf_soft_step[b]++;
      action.expect_retry = 1'b1;
      action.retry = '{tag: page.tag, ch: page.ch, lun: page.lun, retry_step: RETRY_STEP_W'(buf_soft_step[b]),
                       slot_mask: buf_soft_mask[b], restore: 1'b0, soft_step: 1'b1};
    end else if (buf_soft[b]) begin
      action.expect_decode = 1'b1;
      action.decode = '{ch: page.ch, buf_id: page.buf_id, slot_mask: buf_soft_mask[b],
                        soft_mag: ldpc_cfg.soft_mag, iter_limit: ldpc_cfg.soft_iter_limit};
    end else if (page.fail_map != '0 && page.retry_step < len) begin
      action.expect_retry = 1'b1;
      action.retry = '{tag: page.tag, ch: page.ch, lun: page.lun, retry_step: page.retry_step + 1'b1,
                       slot_mask: page.fail_map, restore: 1'b0, soft_step: 1'b0};
    end else if (page.fail_map != '0 && page.ldpc && soft_len != 0) begin
      buf_soft[b] = 1'b1;
      buf_decoding[b] = 1'b0;
      buf_soft_step[b] = 0;
      buf_soft_base[b] = page.retry_step;
      buf_soft_mask[b] = page.fail_map;
      soft_loops++;
      if (soft_len == 1) soft_len_one++;
      if (soft_len == 6) soft_len_six++;
      if (page.retry_step == 0) soft_after_no_retry++;
      action.expect_retry = 1'b1;
      action.retry = '{tag: page.tag, ch: page.ch, lun: page.lun, retry_step: '0,
                       slot_mask: page.fail_map, restore: 1'b0, soft_step: 1'b1};
    end else begin
      if (page.fail_map != '0 && page.ldpc) soft_off_table_ends++;
      if (page.fail_map != '0 && !page.ldpc) bch_table_ends++;
      action.expect_final = 1'b1;
      action.final_rec = '{ch: page.ch, buf_id: page.buf_id, tag: page.tag,
                           retry_steps: (RETRY_STEP_W + 1)'(page.retry_step), fail_map: page.fail_map, soft_done: 1'b0};
      if (page.retry_step != 0) begin
        action.expect_retry = 1'b1;
        action.retry = '{tag: page.tag, ch: page.ch, lun: page.lun, retry_step: '0,
                         slot_mask: '0, restore: 1'b1, soft_step: 1'b0};
      end
    end
    return action;
  endfunction

  function automatic pnf_page_result_t page_of(input int b);
    return '{ch: CH_W'(b >> 1), buf_id: 1'(b), tag: buf_tag[b], lun: buf_lun[b], epoch: buf_epoch[b],
             retry_step: (buf_step[b] > 15) ? RETRY_STEP_W'(15) : RETRY_STEP_W'(buf_step[b]), fail_map: buf_fail[b],
             max_corrected: NERR_W'($urandom()), ldpc: buf_ldpc[b]};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dmover_rrm_page_valid <= 1'b0;
      sched_rrm_retry_ready <= 1'b0;
      sched_rrm_final_ready <= 1'b0;
      dmover_rrm_final_ready <= 1'b0;
      // offered in the clock in which reset ends
      if (release_now && page_queue.size() != 0) begin
        dmover_rrm_page_valid <= 1'b1;
        dmover_rrm_page <= page_of(page_queue.pop_front());
      end
    end else begin
      // page results
      if (dmover_rrm_page_valid && rrm_dmover_page_ready) begin
        int b;
        b = {dmover_rrm_page.ch, dmover_rrm_page.buf_id};
        buf_action[b] = decide(dmover_rrm_page, b);
        buf_final_sched[b] = 1'b0;
        buf_final_dmover[b] = 1'b0;
        if (buf_action[b].expect_retry && !buf_action[b].retry.restore) begin
          retries_seen++;
        end
        if (buf_action[b].expect_final && dmover_rrm_page.fail_map != '0) begin
          table_ends_seen++;
        end
        dmover_rrm_page_valid <= 1'b0;
      end
      if (!(dmover_rrm_page_valid && !rrm_dmover_page_ready) && page_queue.size() != 0) begin
        int b;
        b = page_queue.pop_front();
        dmover_rrm_page_valid <= 1'b1;
        dmover_rrm_page <= page_of(b);
      end

      // retry requests
      if (rrm_sched_retry_valid && sched_rrm_retry_ready) begin
        int found;
        found = -1;
        for (int b = 0; b < NUM_BUFS; b++) begin
          if (buf_waiting[b] && buf_action[b].expect_retry && buf_action[b].retry == rrm_sched_retry) begin
            found = b;
          end
        end
        check(found >= 0, $sformatf("retry request tag %0d step %0d restore %0d expected",
              rrm_sched_retry.tag, rrm_sched_retry.retry_step, rrm_sched_retry.restore));
        if (found >= 0) begin
          buf_action[found].expect_retry = 1'b0;
          if (rrm_sched_retry.restore) begin
            restores_seen++;
          end else if ($urandom_range(99) < 8) begin
            // the retry or soft read is stopped by a die reset, or the read is reset while it
            // waits for the store, so no further page result comes and the buffer's next read
            // starts at step 0
            buf_waiting[found] = 1'b0;
            buf_next_page[found] = 32'hffff_ffff;
            reads_finished++;
            reads_stopped++;
            if (rrm_sched_retry.soft_step) soft_stopped++;
          end else begin
            // the scheduler runs the step and the slots come back with fewer failures, while
            // every slot of a soft step comes back failed from the soft store
            buf_step[found]++;
            if (!rrm_sched_retry.soft_step) begin
              buf_fail[found] = buf_fail[found] & 16'($urandom());
            end
            buf_waiting[found] = 1'b0;
            buf_next_page[found] = cycle + $urandom_range(5, 100);
          end
        end
      end
      sched_rrm_retry_ready <= ($urandom_range(99) < 60);

      // soft decode commands, after which the soft decode pass returns
      if (rrm_soft_dec_valid && soft_rrm_dec_ready) begin
        int b;
        b = {rrm_soft_dec.ch, rrm_soft_dec.buf_id};
        check(buf_waiting[b] && buf_action[b].expect_decode && rrm_soft_dec == buf_action[b].decode,
              $sformatf("soft decode command for buffer %0d mask %h", b, rrm_soft_dec.slot_mask));
        buf_action[b].expect_decode = 1'b0;
        buf_decoding[b] = 1'b1;
        buf_step[b]++;
        buf_fail[b] = ($urandom_range(99) < 40) ? '0 : buf_soft_mask[b] & 16'($urandom());
        if (buf_fail[b] == '0) soft_clean++;
        else soft_failed++;
        buf_waiting[b] = 1'b0;
        buf_next_page[b] = cycle + $urandom_range(5, 100);
      end
      soft_rrm_dec_ready <= ($urandom_range(99) < 50);

      // final records
      if (rrm_sched_final_valid && sched_rrm_final_ready) begin
        int b;
        b = {rrm_sched_final.ch, rrm_sched_final.buf_id};
        check(buf_waiting[b] && buf_action[b].expect_final && !buf_final_sched[b]
              && rrm_sched_final == buf_action[b].final_rec, "final record to the scheduler");
        check(!buf_action[b].expect_retry, "restore accepted before the final record");
        buf_final_sched[b] = 1'b1;
      end
      if (rrm_dmover_final_valid && dmover_rrm_final_ready) begin
        int b;
        b = {rrm_dmover_final.ch, rrm_dmover_final.buf_id};
        check(buf_waiting[b] && buf_action[b].expect_final && !buf_final_dmover[b]
              && rrm_dmover_final == buf_action[b].final_rec, "final record to the data mover");
        check(!buf_action[b].expect_retry, "restore accepted before the final record");
        buf_final_dmover[b] = 1'b1;
      end
      sched_rrm_final_ready <= ($urandom_range(99) < 50);
      dmover_rrm_final_ready <= ($urandom_range(99) < 50);

      for (int b = 0; b < NUM_BUFS; b++) begin
        if (buf_waiting[b] && buf_final_sched[b] && buf_final_dmover[b]) begin
          buf_waiting[b] = 1'b0;
          buf_final_sched[b] = 1'b0;
          buf_final_dmover[b] = 1'b0;
          reads_finished++;
          buf_next_page[b] = 32'hffff_ffff;
        end
        // a new read on a free buffer
        if (!buf_waiting[b] && buf_next_page[b] == 32'hffff_ffff && reads_started < READS) begin
          buf_tag[b] = 8'($urandom());
          buf_lun[b] = CLUN_W'($urandom());
          buf_epoch[b] = EPOCH_W'($urandom());
          buf_step[b] = 0;
          buf_fail[b] = ($urandom_range(99) < 50) ? 16'($urandom()) : '0;
          buf_ldpc[b] = ($urandom_range(99) < 70);
          buf_soft[b] = 1'b0;
          buf_decoding[b] = 1'b0;
          buf_next_page[b] = cycle + $urandom_range(5, 100);
          reads_started++;
        end
        if (!buf_waiting[b] && buf_next_page[b] != 32'hffff_ffff && buf_next_page[b] <= cycle) begin
          buf_waiting[b] = 1'b1;
          page_queue.push_back(b);
        end
      end

      // tables change under traffic
      if ($urandom_range(99) < 2) begin
        cfg_ch_retry_len[$urandom_range(NUM_CH - 1)][$urandom_range(1)] <= RETRY_STEP_W'($urandom());
      end
      if ($urandom_range(99) < 2) begin
        cfg_ch_ldpc[$urandom_range(NUM_CH - 1)][$urandom_range(1)].soft_len <= pick_soft_len();
      end

      begin
        int unsigned at_once;
        at_once = 0;
        for (int b = 0; b < NUM_BUFS; b++) begin
          if (buf_soft[b] && (buf_waiting[b] || buf_next_page[b] != 32'hffff_ffff)) at_once++;
        end
        if (at_once > soft_most_at_once) soft_most_at_once = at_once;
      end
    end
  end

  // soft lengths 0, 1 and 6 are the interesting ones
  function automatic logic [SOFT_LEN_W-1:0] pick_soft_len();
    case ($urandom_range(3))
      0: return '0;
      1: return SOFT_LEN_W'(1);
      2: return SOFT_LEN_W'(SOFT_LEN_MAX);
      default: return SOFT_LEN_W'($urandom_range(SOFT_LEN_MAX));
    endcase
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    reads_started = 0;
    reads_finished = 0;
    retries_seen = 0;
    restores_seen = 0;
    table_ends_seen = 0;
    reads_stopped = 0;
    soft_loops = 0;
    soft_len_one = 0;
    soft_len_six = 0;
    soft_after_no_retry = 0;
    soft_failed = 0;
    soft_clean = 0;
    soft_stopped = 0;
    soft_off_table_ends = 0;
    bch_table_ends = 0;
    soft_most_at_once = 0;
    release_now = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int bank = 0; bank < 2; bank++) begin
        cfg_ch_retry_len[ch][bank] = RETRY_STEP_W'($urandom_range(0, 8));
        cfg_ch_ldpc[ch][bank] = '{soft_len: pick_soft_len(), soft_mag: 21'($urandom()), hard_mag: 3'($urandom()),
                                  hard_iter_limit: 6'($urandom()), soft_iter_limit: 6'($urandom())};
      end
    end
    for (int b = 0; b < NUM_BUFS; b++) begin
      buf_waiting[b] = 1'b0;
      buf_final_sched[b] = 1'b0;
      buf_final_dmover[b] = 1'b0;
      buf_next_page[b] = 32'hffff_ffff;
      buf_soft[b] = 1'b0;
      buf_decoding[b] = 1'b0;
      buf_ldpc[b] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (reads_finished < READS / 2 && cycle < WATCHDOG) begin
      @(posedge clk);
    end

    // reset in mid-traffic
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check_closed("as reset is asserted");
    repeat (3) begin
      @(negedge clk);
      check_closed("in reset");
    end
    page_queue.delete();
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (buf_waiting[b] || buf_next_page[b] != 32'hffff_ffff) begin
        reads_finished++;
      end
      buf_waiting[b] = 1'b0;
      buf_final_sched[b] = 1'b0;
      buf_final_dmover[b] = 1'b0;
      buf_next_page[b] = 32'hffff_ffff;
    end

    // a page result offered in the first clock after reset
    buf_tag[5] = 8'($urandom());
    buf_step[5] = 0;
    buf_ldpc[5] = 1'b0;
    buf_soft[5] = 1'b0;
    buf_fail[5] = 16'h0100;
    buf_next_page[5] = cycle;
    buf_waiting[5] = 1'b1;
    reads_started++;
    page_queue.push_back(5);
    release_now = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    release_now = 1'b0;
    check(dmover_rrm_page_valid && !rrm_dmover_page_ready, "page result held off in the first clock");
    check_closed("in the first clock");
    @(negedge clk);
    check(rrm_dmover_page_ready, "page result ready in the second clock");

    while (reads_finished < READS && cycle < WATCHDOG) begin
      @(posedge clk);
    end
    check(reads_finished == READS, $sformatf("%0d of %0d reads finished", reads_finished, READS));
    check(retries_seen > 100 && restores_seen > 100 && table_ends_seen > 10 && reads_stopped > 20,
          $sformatf("coverage: %0d retries, %0d restores, %0d table ends, %0d stopped loops",
                    retries_seen, restores_seen, table_ends_seen, reads_stopped));
    $display("%0d retries, %0d restores, %0d table ends, %0d stopped loops", retries_seen, restores_seen,
             table_ends_seen, reads_stopped);
    check(soft_loops > 50 && soft_len_one > 5 && soft_len_six > 5 && soft_after_no_retry > 5 && soft_failed > 5
          && soft_clean > 5 && soft_stopped > 5 && soft_off_table_ends > 5 && bch_table_ends > 5
          && soft_most_at_once >= 2,
          $sformatf("soft coverage: %0d loops, %0d at length 1, %0d at length 6, %0d without retry steps",
                    soft_loops, soft_len_one, soft_len_six, soft_after_no_retry));
    $display("%0d soft loops (%0d at length 1, %0d at length 6, %0d without retry steps), %0d failed and %0d clean after the soft decode, %0d stopped, %0d LDPC and %0d BCH table ends without a soft loop, %0d loops at once",
             soft_loops, soft_len_one, soft_len_six, soft_after_no_retry, soft_failed, soft_clean, soft_stopped,
             soft_off_table_ends, bch_table_ends, soft_most_at_once);
    if (failed == 0) begin
      $display("PASS tb_pnf_rrm seed %0d", seed);
    end else begin
      $display("FAIL tb_pnf_rrm seed %0d", seed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

module tb_pnf_ldpc_soft_data #(
  parameter int unsigned NUM_CH = 8,
  parameter int unsigned NUM_DEC = 4
);
  import pnf_pkg::*;
  import pnf_nand_model_pkg::*;

  localparam int unsigned SLOT_BITS = LDPC_N;
  localparam int unsigned WAIT_LIMIT = 20_000;

  typedef logic [WORD_BITS-1:0] word_t;

  logic clk;

  `include "bench_check.svh"

  logic rst_n;

  logic             [NUM_CH-1:0][BUFS_PER_CH-1:0] sched_soft_req;
  logic             [NUM_CH-1:0][BUFS_PER_CH-1:0] soft_sched_grant;
  logic                                           rrm_final_fire;
  pnf_read_final_t                                rrm_final;
  logic                                           dmover_release_fire;
  pnf_buf_event_t                                 dmover_release;
  logic                                           comb_valid;
  logic                                           comb_ready;
  pnf_ldpc_job_t                                  comb_job;
  logic                                           comb_done_valid;
  logic                                           comb_done_ready;
  pnf_ldpc_result_t                               comb_done;
  logic                                           pbuf_valid;
  logic                                           pbuf_ready;
  logic             [CH_W-1:0]                    pbuf_ch;
  pnf_pbuf_req_t                                  pbuf_req;
  logic                                           pbuf_rvalid;
  logic             [WORD_BITS-1:0]               pbuf_rdata;
  logic                                           dec_valid;
  logic                                           dec_ready;
  pnf_soft_dec_cmd_t                              dec_cmd;
  logic                                           job_valid;
  logic                                           job_ready;
  pnf_ldpc_job_t                                  soft_job;
  logic             [NUM_DEC-1:0]                 load_valid;
  logic             [NUM_DEC-1:0]                 load_ready;
  logic             [NUM_DEC-1:0][SLOT_W-1:0]     load_slot;
  logic             [NUM_DEC-1:0]                 word_valid;
  logic             [WORD_BITS-1:0]               load_word;

  pnf_ldpc_soft #(
    .NUM_CH      (NUM_CH),
    .NUM_DECODERS(NUM_DEC)
  ) u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .sched_soft_req           (sched_soft_req),
    .soft_sched_grant         (soft_sched_grant),
    .rrm_final_fire           (rrm_final_fire),
    .rrm_final                (rrm_final),
    .dmover_release_fire      (dmover_release_fire),
    .dmover_release           (dmover_release),
    .ldpc_soft_comb_valid     (comb_valid),
    .soft_ldpc_comb_ready     (comb_ready),
    .ldpc_soft_comb           (comb_job),
    .soft_ldpc_comb_done_valid(comb_done_valid),
    .ldpc_soft_comb_done_ready(comb_done_ready),
    .soft_ldpc_comb_done      (comb_done),
    .soft_ldpc_pbuf_valid     (pbuf_valid),
    .ldpc_soft_pbuf_ready     (pbuf_ready),
    .soft_ldpc_pbuf_ch        (pbuf_ch),
    .soft_ldpc_pbuf_req       (pbuf_req),
    .ldpc_soft_pbuf_rvalid    (pbuf_rvalid),
    .ldpc_soft_pbuf_rdata     (pbuf_rdata),
    .rrm_soft_dec_valid       (dec_valid),
    .soft_rrm_dec_ready       (dec_ready),
    .rrm_soft_dec             (dec_cmd),
    .soft_ldpc_job_valid      (job_valid),
    .ldpc_soft_job_ready      (job_ready),
    .soft_ldpc_job            (soft_job),
    .ldpc_soft_load_valid     (load_valid),
    .soft_ldpc_load_ready     (load_ready),
    .ldpc_soft_load_slot      (load_slot),
    .soft_ldpc_word_valid     (word_valid),
    .soft_ldpc_word           (load_word)
  );

  // one NAND LUN, read once per strobe
  pnf_nand_target     target;
  pnf_nand_error_spec spec;
  page_t              page;
  bit [7:0]           strobe_offset [SOFT_ENTRIES];

  // expected store contents of every slot
  bit                    expect_sign [SLOTS_PER_PAGE][SLOT_BITS];
  bit [SOFT_COUNT_W-1:0] expect_count [SLOTS_PER_PAGE][SLOT_BITS];
  word_t                 expect_word [SLOTS_PER_PAGE][SOFT_WORDS_PER_SLOT];

  // the owner's page buffer
  word_t mem [NUM_CH][BUFS_PER_CH][BUF_WORDS];
  word_t read_pipe [PBUF_RD_LATENCY];
  bit    read_pipe_valid [PBUF_RD_LATENCY];
  int    ready_percent = 100;
  int    owner_ch;
  int    owner_buf;
  int    pbuf_errors;
  int    reads_per_slot [SLOTS_PER_PAGE];

  always @(posedge clk) begin
    for (int s = PBUF_RD_LATENCY - 1; s > 0; s--) begin
      read_pipe[s] <= read_pipe[s-1];
      read_pipe_valid[s] <= read_pipe_valid[s-1];
    end
    read_pipe_valid[0] <= 1'b0;
    if (!rst_n) begin
      pbuf_ready <= 1'b0;
      for (int s = 0; s < PBUF_RD_LATENCY; s++) read_pipe_valid[s] <= 1'b0;
    end else begin
      if (pbuf_valid && pbuf_ready) begin
        if (pbuf_req.we) begin
          pbuf_errors++;
          $display("  page-buffer write at channel %0d buffer %0d word %0d", pbuf_ch, pbuf_req.buf_id, pbuf_req.addr);
        end else if (int'(pbuf_ch) != owner_ch || int'(pbuf_req.buf_id) != owner_buf
                     || pbuf_req.addr >= BUF_ADDR_W'(BUF_WORDS)) begin
          pbuf_errors++;
          $display("  page-buffer read at channel %0d buffer %0d word %0d, outside the owner's buffer", pbuf_ch,
                   pbuf_req.buf_id, pbuf_req.addr);
        end else begin
          read_pipe[0] <= mem[pbuf_ch][pbuf_req.buf_id][pbuf_req.addr];
          read_pipe_valid[0] <= 1'b1;
          reads_per_slot[pbuf_req.addr/WORDS_PER_SLOT]++;
        end
      end
      pbuf_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  always_comb begin
    pbuf_rvalid = read_pipe_valid[PBUF_RD_LATENCY-1];
    pbuf_rdata = pbuf_rvalid ? read_pipe[PBUF_RD_LATENCY-1] : 'x;
  end

  // combine results
  int               done_percent = 100;
  pnf_ldpc_result_t comb_results [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      comb_done_ready <= 1'b0;
    end else begin
      if (comb_done_valid && comb_done_ready) comb_results.push_back(comb_done);
      comb_done_ready <= ($urandom_range(99) < done_percent);
    end
  end

  // soft decode jobs
  int            job_percent = 100;
  pnf_ldpc_job_t soft_jobs [$];
  pnf_ldpc_job_t jobs_to_load [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        soft_jobs.push_back(soft_job);
        jobs_to_load.push_back(soft_job);
      end
      job_ready <= ($urandom_range(99) < job_percent);
    end
  end

  // soft input words of every decoder
  int  loading_slot [NUM_DEC];
  int  words_seen [NUM_DEC];
  int  word_errors;
  int  bad_words;
  int  loads_done;
  bit  loaded_slot [SLOTS_PER_PAGE];
  int  most_loading;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int busy = 0;
      if ($countones(word_valid) > 1) begin
        word_errors++;
        $display("  soft input words to decoders %b in one clock", word_valid);
      end
      for (int d = 0; d < NUM_DEC; d++) begin
        if (loading_slot[d] >= 0) busy++;
        if (!word_valid[d]) continue;
        if (loading_slot[d] < 0 || words_seen[d] >= int'(SOFT_WORDS_PER_SLOT)) begin
          word_errors++;
          $display("  soft input word to decoder %0d outside a load", d);
          continue;
        end
        if (load_word !== expect_word[loading_slot[d]][words_seen[d]]) begin
          if (bad_words < 10) begin
            $display("  slot %0d store word %0d: seen %064h, expected %064h", loading_slot[d], words_seen[d],
                     load_word, expect_word[loading_slot[d]][words_seen[d]]);
          end
          bad_words++;
        end
        words_seen[d]++;
        if (words_seen[d] == int'(SOFT_WORDS_PER_SLOT)) begin
          loaded_slot[loading_slot[d]] = 1'b1;
          loads_done++;
        end
      end
      if (busy > most_loading) most_loading = busy;
    end
  end

  // decoder model
  bit stop_decoders;
  int running_decoders;

  task automatic decoder(int d);
    running_decoders++;
    while (!stop_decoders) begin
      pnf_ldpc_job_t picked;
      @(negedge clk);
      if (jobs_to_load.size() == 0) continue;
      picked = jobs_to_load.pop_front();
      repeat ($urandom_range(3)) @(negedge clk);
      load_valid[d] = 1'b1;
      load_slot[d] = picked.slot;
      loading_slot[d] = picked.slot;
      words_seen[d] = 0;
      wait_ready($sformatf("load_ready_%0d", d), d);
      load_valid[d] = 1'b0;
      while (!stop_decoders && words_seen[d] < int'(SOFT_WORDS_PER_SLOT)) @(negedge clk);
      loading_slot[d] = -1;
      repeat ($urandom_range(20)) @(negedge clk);
    end
    running_decoders--;
  endtask

  // stimulus
  task automatic clear_ports();
    sched_soft_req = '0;
    rrm_final_fire = 1'b0;
    rrm_final = '0;
    dmover_release_fire = 1'b0;
    dmover_release = '0;
    comb_valid = 1'b0;
    comb_job = '0;
    dec_valid = 1'b0;
    dec_cmd = '0;
    load_valid = '0;
    load_slot = '0;
    for (int d = 0; d < NUM_DEC; d++) loading_slot[d] = -1;
  endtask

  // Called at a falling edge with valid set, it returns at the falling edge after the transfer. Inputs
  // change only at falling edges, so that no input races the design's rising edge.
  localparam int READY_COMB = -2;
  localparam int READY_DEC = -1;

  function automatic logic ready_of(int port);
    if (port == READY_COMB) return comb_ready;
    if (port == READY_DEC) return dec_ready;
    return load_ready[port];
  endfunction

  task automatic wait_ready(string name, int port);
    int clocks = 0;
    #1;
    while (!ready_of(port)) begin
      @(negedge clk);
      #1;
      if (++clocks > WAIT_LIMIT) begin
        check(name, 1'b0, $sformatf("no handshake within %0d clocks", WAIT_LIMIT));
        break;
      end
    end
    @(negedge clk);
  endtask

  // a fresh page of random bits on the LUN and the soft bits of every slot
  task automatic new_page(int unsigned soft_len, int unsigned errors, int unsigned marginals, bit [31:0] seed);
    void'($urandom(seed));
    page = new[PAGE_BEATS];
    foreach (page[i]) page[i] = $urandom();
    target.write_page(0, 0, page);
    spec = new(0);
    for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
      // chunk and word edges, then random bits, some beyond every strobe and some never wrong
      spec.add_soft_error(s, 0, 1);
      spec.add_soft_error(s, SLOT_BITS - 1, soft_len + 1);
      spec.add_soft_marginal(s, 63, 1);
      spec.add_soft_marginal(s, 64, soft_len);
      spec.add_soft_error(s, 255, soft_len);
      spec.add_soft_marginal(s, 256, 0);
      spec.add_soft_random(s, errors, marginals, -1, soft_len + 2, seed + s * 7919);
    end
    target.set_errors(0, 0, spec);
  endtask

  // expectation from the spec alone: the center read gives the sign, each strobe that reads
  // the bit otherwise adds one
  task automatic expect_store(int unsigned soft_len);
    bit [DQ_W-1:0] beat;
    int            wrong_uncounted = 0;
    int            wrong_counted = 0;
    int            right_counted = 0;
    int            largest = 0;
    for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
      for (int j = 0; j < SLOT_BITS; j++) begin
        int unsigned byte_index = s * SLOT_BYTES + j / 8;
        beat = page[byte_index/4];
        expect_sign[s][j] = beat[(byte_index%4)*8+7-j%8];
        expect_count[s][j] = '0;
      end
      foreach (spec.soft_position[s][i]) begin
        int unsigned position = spec.soft_position[s][i];
        bit center_wrong = spec.soft_wrong(s, i, strobe_offset[0]);
        int count = 0;
        for (int k = 1; k <= int'(soft_len); k++) begin
          if (spec.soft_wrong(s, i, strobe_offset[k]) != center_wrong) count++;
        end
        expect_sign[s][position] ^= center_wrong;
        expect_count[s][position] = SOFT_COUNT_W'((count > 7) ? 7 : count);
        if (center_wrong && count == 0) wrong_uncounted++;
        if (center_wrong && count != 0) wrong_counted++;
        if (!center_wrong && count != 0) right_counted++;
        if (count > largest) largest = count;
      end
    end
    for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
      for (int j = 0; j < SLOT_BITS; j++) begin
        int unsigned w = j / SOFT_CHUNK_BITS;
        int unsigned chunk_bit = j % SOFT_CHUNK_BITS;
        expect_word[s][w][chunk_bit] = expect_sign[s][j];
        expect_word[s][w][SOFT_CHUNK_BITS+SOFT_COUNT_W*chunk_bit+:SOFT_COUNT_W] = expect_count[s][j];
      end
    end
    $display("  store bits: %0d wrong at count 0, %0d wrong and counted, %0d right and counted, largest count %0d",
             wrong_uncounted, wrong_counted, right_counted, largest);
  endtask

  // the page buffer takes the masked slots of the LUN's read at one strobe's offset
  task automatic read_strobe(int unsigned k, bit [SLOTS_PER_PAGE-1:0] mask);
    target.lun[0].features[8'h89] = {24'd0, strobe_offset[k]};
    target.array_read(0, 0, 1'b0, 0);
    for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
      if (!mask[s]) continue;
      for (int i = 0; i < int'(SLOT_BYTES); i++) begin
        int unsigned byte_index = s * SLOT_BYTES + i;
        mem[owner_ch][owner_buf][s*WORDS_PER_SLOT+i/WORD_BYTES][8*(i%WORD_BYTES)+:8] =
            target.lun[0].page_reg[0][byte_index/4][(byte_index%4)*8+:8];
      end
    end
  endtask

  task automatic take_store(int ch, int buf_index, string label);
    int clocks = 0;
    owner_ch = ch;
    owner_buf = buf_index;
    @(negedge clk);
    sched_soft_req[ch][buf_index] = 1'b1;
    while (!soft_sched_grant[ch][buf_index]) begin
      @(negedge clk);
      if (++clocks > WAIT_LIMIT) break;
    end
    check({label, "_grant"}, soft_sched_grant[ch][buf_index] && $countones(soft_sched_grant) == 1,
          $sformatf("grant %h for a request of channel %0d buffer %0d", soft_sched_grant, ch, buf_index));
    // the scheduler drops the bit when it dispatches soft step 0
    repeat ($urandom_range(4)) @(negedge clk);
    sched_soft_req[ch][buf_index] = 1'b0;
  endtask

  task automatic combine_step(int unsigned k, bit [SLOTS_PER_PAGE-1:0] mask, string label);
    int expected_results = $countones(mask);
    int clocks = 0;
    int bad_results = 0;
    read_strobe(k, mask);
    comb_results.delete();
    for (int s = 0; s < SLOTS_PER_PAGE; s++) reads_per_slot[s] = 0;
    @(negedge clk);
    for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
      if (!mask[s]) continue;
      comb_valid = 1'b0;
      repeat ($urandom_range(2)) @(negedge clk);
      comb_job = '0;
      comb_job.ch = CH_W'(owner_ch);
      comb_job.buf_id = owner_buf[0];
      comb_job.slot = SLOT_W'(s);
      comb_job.kind = LDPC_COMBINE;
      comb_job.strobe0 = (k == 0);
      comb_valid = 1'b1;
      wait_ready({label, "_comb_ready"}, READY_COMB);
    end
    comb_valid = 1'b0;
    while (comb_results.size() < expected_results && clocks < WAIT_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    check({label, "_comb_results"}, comb_results.size() == expected_results,
          $sformatf("step %0d: %0d combine results of %0d", k, comb_results.size(), expected_results));
    foreach (comb_results[i]) begin
      pnf_ldpc_result_t r = comb_results[i];
      if (int'(r.ch) != owner_ch || int'(r.buf_id) != owner_buf || !mask[r.slot] || r.kind != LDPC_COMBINE
          || !r.fail || r.iterations != 0 || r.corrected != 0) begin
        bad_results++;
        $display("  step %0d combine result ch %0d buffer %0d slot %0d kind %0d fail %0d iterations %0d corrected %0d",
                 k, r.ch, r.buf_id, r.slot, r.kind, r.fail, r.iterations, r.corrected);
      end
    end
    check({label, "_comb_fields"}, bad_results == 0, $sformatf("step %0d: %0d results with wrong fields", k,
                                                               bad_results));
    for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
      if (mask[s] && reads_per_slot[s] != int'(WORDS_PER_SLOT)) begin
        check({label, "_comb_reads"}, 1'b0, $sformatf("step %0d slot %0d: %0d page-buffer reads", k, s,
                                                      reads_per_slot[s]));
      end
    end
  endtask

  task automatic decode_pass(bit [SLOTS_PER_PAGE-1:0] mask, pnf_soft_mag_t magnitudes, int unsigned limit,
                             string label);
    int total = $countones(mask);
    int clocks = 0;
    int previous = -1;
    int order_errors = 0;
    soft_jobs.delete();
    jobs_to_load.delete();
    loads_done = 0;
    bad_words = 0;
    most_loading = 0;
    foreach (loaded_slot[s]) loaded_slot[s] = 1'b0;
    dec_cmd = '0;
    dec_cmd.ch = CH_W'(owner_ch);
    dec_cmd.buf_id = owner_buf[0];
    dec_cmd.slot_mask = mask;
    dec_cmd.soft_mag = magnitudes;
    dec_cmd.iter_limit = LDPC_ITER_W'(limit);
    @(negedge clk);
    dec_valid = 1'b1;
    wait_ready({label, "_dec_ready"}, READY_DEC);
    dec_valid = 1'b0;
    stop_decoders = 1'b0;
    for (int d = 0; d < NUM_DEC; d++) begin
      fork
        automatic int index = d;
        decoder(index);
      join_none
    end
    while (loads_done < total && clocks < WAIT_LIMIT * total) begin
      @(negedge clk);
      clocks++;
    end
    stop_decoders = 1'b1;
    while (running_decoders != 0) @(negedge clk);
    load_valid = '0;
    for (int d = 0; d < NUM_DEC; d++) loading_slot[d] = -1;
    check({label, "_soft_jobs"}, soft_jobs.size() == total, $sformatf("%0d soft jobs for %0d slots",
                                                                      soft_jobs.size(), total));
    foreach (soft_jobs[i]) begin
      pnf_ldpc_job_t j = soft_jobs[i];
      if (int'(j.ch) != owner_ch || int'(j.buf_id) != owner_buf || j.kind != LDPC_SOFT || !mask[j.slot]
          || int'(j.slot) <= previous || j.soft_mag != magnitudes || int'(j.iter_limit) != limit) begin
        order_errors++;
        $display("  soft job %0d: ch %0d buffer %0d slot %0d kind %0d limit %0d magnitudes %h", i, j.ch, j.buf_id,
                 j.slot, j.kind, j.iter_limit, j.soft_mag);
      end
      previous = j.slot;
    end
    check({label, "_job_fields"}, order_errors == 0, $sformatf("%0d soft jobs out of order or with wrong fields",
                                                               order_errors));
    check({label, "_loads"}, loads_done == total, $sformatf("%0d of %0d slots loaded", loads_done, total));
    check({label, "_store_words"}, bad_words == 0, $sformatf("%0d store words differ from the NAND spec",
                                                             bad_words));
    $display("  %s: %0d slots loaded, at most %0d decoders loading at once", label, loads_done, most_loading);
  endtask

  task automatic release_store(bit by_final, string label);
    int clocks = 0;
    @(negedge clk);
    if (by_final) begin
      rrm_final = '0;
      rrm_final.ch = CH_W'(owner_ch);
      rrm_final.buf_id = owner_buf[0];
      rrm_final.soft_done = 1'b1;
      rrm_final_fire = 1'b1;
    end else begin
      dmover_release = '0;
      dmover_release.ch = CH_W'(owner_ch);
      dmover_release.buf_id = owner_buf[0];
      dmover_release_fire = 1'b1;
    end
    @(negedge clk);
    rrm_final_fire = 1'b0;
    dmover_release_fire = 1'b0;
    while (soft_sched_grant != '0 && clocks < 100) begin
      @(negedge clk);
      clocks++;
    end
    check({label, "_release"}, soft_sched_grant == '0, "the grant stays after the release");
  endtask

  // one soft loop
  task automatic soft_loop(string label, int ch, int buf_index, int unsigned soft_len, bit [SLOTS_PER_PAGE-1:0] mask,
                           pnf_soft_mag_t magnitudes, bit by_final);
    int failed_before = failed;
    take_store(ch, buf_index, label);
    for (int k = 0; k <= int'(soft_len); k++) combine_step(k, mask, label);
    decode_pass(mask, magnitudes, 12, label);
    check({label, "_page_buffer"}, pbuf_errors == 0, $sformatf("%0d page-buffer requests out of place",
                                                               pbuf_errors));
    release_store(by_final, label);
    $display("%s %s (SOFT_LEN %0d, slots %h, channel %0d buffer %0d)", (failed == failed_before) ? "PASS" : "FAIL",
             label, soft_len, mask, ch, buf_index);
  endtask

  pnf_soft_mag_t reset_magnitudes;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    target = new("soft");
    reset_magnitudes = 21'h05_3977;
    clear_ports();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // strobe k reads at P1 = k
    for (int k = 0; k < SOFT_ENTRIES; k++) strobe_offset[k] = 8'(k);

    // center read only: counts stay 0
    new_page(0, 120, 30, seed + 10);
    expect_store(0);
    soft_loop("len0", 0, 0, 0, '1, reset_magnitudes, 1'b1);

    // one strobe, on a few slots of the other buffer
    new_page(1, 150, 40, seed + 20);
    expect_store(1);
    soft_loop("len1", 7 % NUM_CH, 1, 1, 16'h8025, reset_magnitudes, 1'b0);

    // six strobes on every slot, with back-pressure on every port
    ready_percent = 60;
    done_percent = 50;
    job_percent = 40;
    new_page(6, 200, 60, seed + 30);
    expect_store(6);
    soft_loop("len6", 3 % NUM_CH, 0, 6, '1, 21'h0a_c688, 1'b1);

    // six strobes on offsets that step both ways from the center, over the last loop's slots
    strobe_offset = '{8'd0, 8'hff, 8'd1, 8'hfe, 8'd2, 8'hfd, 8'd3, 8'd0};
    ready_percent = 100;
    done_percent = 100;
    job_percent = 100;
    new_page(6, 200, 60, seed + 40);
    expect_store(6);
    soft_loop("len6_both_ways", 3 % NUM_CH, 0, 6, '1, reset_magnitudes, 1'b0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(20_000_000);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

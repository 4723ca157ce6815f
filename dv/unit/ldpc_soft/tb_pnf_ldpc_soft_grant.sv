module tb_pnf_ldpc_soft_grant;
  import pnf_pkg::*;

  parameter int unsigned NUM_CH = 8;
  parameter int unsigned NUM_DEC = 4;
  localparam int unsigned NUM_CTX = NUM_CH * BUFS_PER_CH;
  localparam int unsigned STORE_WORDS = SLOTS_PER_PAGE * SOFT_WORDS_PER_SLOT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [NUM_CH-1:0][BUFS_PER_CH-1:0] sched_soft_req;
  logic [NUM_CH-1:0][BUFS_PER_CH-1:0] soft_sched_grant;
  logic                               rrm_final_fire;
  pnf_read_final_t                    rrm_final;
  logic                               dmover_release_fire;
  pnf_buf_event_t                     dmover_release;
  logic                               ldpc_soft_comb_valid;
  logic                               soft_ldpc_comb_ready;
  pnf_ldpc_job_t                      ldpc_soft_comb;
  logic                               soft_ldpc_comb_done_valid;
  logic                               ldpc_soft_comb_done_ready;
  pnf_ldpc_result_t                   soft_ldpc_comb_done;
  logic                               soft_ldpc_pbuf_valid;
  logic                               ldpc_soft_pbuf_ready;
  logic [CH_W-1:0]                    soft_ldpc_pbuf_ch;
  pnf_pbuf_req_t                      soft_ldpc_pbuf_req;
  logic                               ldpc_soft_pbuf_rvalid;
  logic [WORD_BITS-1:0]               ldpc_soft_pbuf_rdata;
  logic                               rrm_soft_dec_valid;
  logic                               soft_rrm_dec_ready;
  pnf_soft_dec_cmd_t                  rrm_soft_dec;
  logic                               soft_ldpc_job_valid;
  logic                               ldpc_soft_job_ready;
  pnf_ldpc_job_t                      soft_ldpc_job;
  logic [NUM_DEC-1:0]                 ldpc_soft_load_valid;
  logic [NUM_DEC-1:0]                 soft_ldpc_load_ready;
  logic [NUM_DEC-1:0][SLOT_W-1:0]     ldpc_soft_load_slot;
  logic [NUM_DEC-1:0]                 soft_ldpc_word_valid;
  logic [WORD_BITS-1:0]               soft_ldpc_word;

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
    .ldpc_soft_comb_valid     (ldpc_soft_comb_valid),
    .soft_ldpc_comb_ready     (soft_ldpc_comb_ready),
    .ldpc_soft_comb           (ldpc_soft_comb),
    .soft_ldpc_comb_done_valid(soft_ldpc_comb_done_valid),
    .ldpc_soft_comb_done_ready(ldpc_soft_comb_done_ready),
    .soft_ldpc_comb_done      (soft_ldpc_comb_done),
    .soft_ldpc_pbuf_valid     (soft_ldpc_pbuf_valid),
    .ldpc_soft_pbuf_ready     (ldpc_soft_pbuf_ready),
    .soft_ldpc_pbuf_ch        (soft_ldpc_pbuf_ch),
    .soft_ldpc_pbuf_req       (soft_ldpc_pbuf_req),
    .ldpc_soft_pbuf_rvalid    (ldpc_soft_pbuf_rvalid),
    .ldpc_soft_pbuf_rdata     (ldpc_soft_pbuf_rdata),
    .rrm_soft_dec_valid       (rrm_soft_dec_valid),
    .soft_rrm_dec_ready       (soft_rrm_dec_ready),
    .rrm_soft_dec             (rrm_soft_dec),
    .soft_ldpc_job_valid      (soft_ldpc_job_valid),
    .ldpc_soft_job_ready      (ldpc_soft_job_ready),
    .soft_ldpc_job            (soft_ldpc_job),
    .ldpc_soft_load_valid     (ldpc_soft_load_valid),
    .soft_ldpc_load_ready     (soft_ldpc_load_ready),
    .ldpc_soft_load_slot      (ldpc_soft_load_slot),
    .soft_ldpc_word_valid     (soft_ldpc_word_valid),
    .soft_ldpc_word           (soft_ldpc_word)
  );

  int passed = 0;
  int failed = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t %s", $time, what);
    end
  endtask

  task automatic close_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, errors - errors_before);
    end
  endtask

  // reference grant order: requests queue when their bit rises (same clock by index),
  // leave when it falls, and the oldest is granted in a clock without an owner
  int          model_order[$];
  int          model_owner = -1;
  logic [NUM_CTX-1:0] model_req_q = '0;
  int          grants_seen = 0;
  int          grant_log[$];

  function automatic int ctx_of(input logic [CH_W-1:0] ch, input logic buf_id);
    return int'(ch) * BUFS_PER_CH + int'(buf_id);
  endfunction

  always @(posedge clk) begin
    logic [NUM_CTX-1:0] req;
    logic [NUM_CTX-1:0] expected;
    req = sched_soft_req;
    if (!rst_n) begin
      model_order.delete();
      model_owner = -1;
      model_req_q = '0;
    end else begin
      expected = '0;
      if (model_owner >= 0) expected[model_owner] = 1'b1;
      check(soft_sched_grant == expected, $sformatf(
            "grant %h, reference %h", soft_sched_grant, expected));
      for (int i = 0; i < int'(NUM_CTX); i++) begin
        if (req[i] && !model_req_q[i]) model_order.push_back(i);
      end
      for (int k = model_order.size() - 1; k >= 0; k--) begin
        if (!req[model_order[k]]) model_order.delete(k);
      end
      if (model_owner < 0) begin
        if (model_order.size() != 0) begin
          model_owner = model_order.pop_front();
          grants_seen++;
          grant_log.push_back(model_owner);
        end
      end else if ((rrm_final_fire && ctx_of(rrm_final.ch, rrm_final.buf_id) == model_owner) ||
                   (dmover_release_fire &&
                    ctx_of(dmover_release.ch, dmover_release.buf_id) == model_owner)) begin
        model_owner = -1;
      end
      model_req_q = req;
    end
  end

  // page buffer model, reads answered PBUF_RD_LATENCY clocks after they are taken
  logic [WORD_BITS-1:0] pbuf_mem[NUM_CH][BUFS_PER_CH][BUF_WORDS];
  int                   pbuf_ready_pct = 100;
  logic [PBUF_RD_LATENCY-1:0] pbuf_pipe_valid = '0;
  logic [WORD_BITS-1:0] pbuf_pipe_data[PBUF_RD_LATENCY];
  int                   pbuf_reads = 0;

  always @(negedge clk) begin
    ldpc_soft_pbuf_ready <= rst_n && (($urandom % 100) < pbuf_ready_pct);
  end

  always @(posedge clk) begin
    if (soft_ldpc_pbuf_valid && ldpc_soft_pbuf_ready) begin
      pbuf_reads++;
      check(!soft_ldpc_pbuf_req.we, "store wrote the page buffer");
    end
    for (int k = PBUF_RD_LATENCY - 1; k > 0; k--) pbuf_pipe_data[k] <= pbuf_pipe_data[k-1];
    pbuf_pipe_data[0] <= pbuf_mem[soft_ldpc_pbuf_ch][soft_ldpc_pbuf_req.buf_id]
        [soft_ldpc_pbuf_req.addr];
    pbuf_pipe_valid <= {
      pbuf_pipe_valid[PBUF_RD_LATENCY-2:0], soft_ldpc_pbuf_valid && ldpc_soft_pbuf_ready
    };
  end

  assign ldpc_soft_pbuf_rvalid = pbuf_pipe_valid[PBUF_RD_LATENCY-1];
  assign ldpc_soft_pbuf_rdata = pbuf_pipe_data[PBUF_RD_LATENCY-1];

  // codeword bit j of a slot: slot byte j / 8, most significant bit first, byte k of a
  // page-buffer word in its bits 8k + 7 to 8k
  function automatic logic pbuf_bit(input int ch, input int buf_id, input int slot, input int j);
    int word;
    int position;
    word = slot * WORDS_PER_SLOT + j / WORD_BITS;
    position = ((j % WORD_BITS) / 8) * 8 + 7 - (j % 8);
    return pbuf_mem[ch][buf_id][word][position];
  endfunction

  // expected store, from the combine rule
  logic       exp_sign[SLOTS_PER_PAGE][LDPC_N];
  logic [2:0] exp_count[SLOTS_PER_PAGE][LDPC_N];

  function automatic logic [WORD_BITS-1:0] exp_word(input int slot, input int w);
    logic [WORD_BITS-1:0] word;
    for (int j = 0; j < int'(SOFT_CHUNK_BITS); j++) begin
      word[j] = exp_sign[slot][w*SOFT_CHUNK_BITS+j];
      word[SOFT_CHUNK_BITS+3*j+:3] = exp_count[slot][w*SOFT_CHUNK_BITS+j];
    end
    return word;
  endfunction

  // drivers
  int done_ready_pct = 100;
  int job_ready_pct = 100;

  always @(negedge clk) begin
    ldpc_soft_comb_done_ready <= ($urandom % 100) < done_ready_pct;
    ldpc_soft_job_ready <= ($urandom % 100) < job_ready_pct;
  end

  task automatic idle_inputs();
    sched_soft_req = '0;
    rrm_final_fire = 1'b0;
    rrm_final = '0;
    dmover_release_fire = 1'b0;
    dmover_release = '0;
    ldpc_soft_comb_valid = 1'b0;
    ldpc_soft_comb = '0;
    rrm_soft_dec_valid = 1'b0;
    rrm_soft_dec = '0;
    ldpc_soft_load_valid = '0;
    ldpc_soft_load_slot = '0;
  endtask

  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic raise(input int ctx);
    sched_soft_req[ctx/BUFS_PER_CH][ctx%BUFS_PER_CH] = 1'b1;
  endtask

  task automatic drop(input int ctx);
    sched_soft_req[ctx/BUFS_PER_CH][ctx%BUFS_PER_CH] = 1'b0;
  endtask

  task automatic release_final(input int ctx);
    rrm_final = '0;
    rrm_final.ch = CH_W'(ctx / BUFS_PER_CH);
    rrm_final.buf_id = 1'(ctx % BUFS_PER_CH);
    rrm_final.fail_map = 16'($urandom);
    rrm_final_fire = 1'b1;
    @(negedge clk);
    rrm_final_fire = 1'b0;
  endtask

  task automatic release_buffer(input int ctx);
    dmover_release = '0;
    dmover_release.ch = CH_W'(ctx / BUFS_PER_CH);
    dmover_release.buf_id = 1'(ctx % BUFS_PER_CH);
    dmover_release_fire = 1'b1;
    @(negedge clk);
    dmover_release_fire = 1'b0;
  endtask

  function automatic int owner_now();
    for (int i = 0; i < int'(NUM_CTX); i++) begin
      if (soft_sched_grant[i/BUFS_PER_CH][i%BUFS_PER_CH]) return i;
    end
    return -1;
  endfunction

  task automatic wait_owner(input int ctx, input int limit = 20);
    int count;
    count = 0;
    while (owner_now() != ctx && count < limit) begin
      @(negedge clk);
      count++;
    end
    check(owner_now() == ctx, $sformatf("context %0d not granted, owner %0d", ctx, owner_now()));
  endtask

  // requests rise in a known order while another context owns the store
  task automatic test_order();
    int errors_at_start;
    int c0, c1, c2, c3;
    errors_at_start = errors;
    c0 = 3;
    c1 = NUM_CTX - 1;
    c2 = 0;
    c3 = 5;
    raise(c0);
    wait_owner(c0);
    drop(c0);
    raise(c1);
    clocks(2);
    raise(c2);
    raise(c3);
    clocks(3);
    release_final(c0);
    wait_owner(c1);
    drop(c1);
    clocks(4);
    release_buffer(c1);
    wait_owner(c2);
    drop(c2);
    clocks(4);
    release_final(c2);
    wait_owner(c3);
    drop(c3);
    release_buffer(c3);
    clocks(3);
    check(owner_now() == -1, "store still owned");
    close_test("order", errors_at_start);
  endtask

  // a waiting request withdrawn errors_at_start its grant leaves the age order, and a new rise
  // queues it behind the others
  task automatic test_withdraw();
    int errors_at_start;
    errors_at_start = errors;
    raise(1);
    wait_owner(1);
    drop(1);
    raise(2);
    clocks(1);
    raise(4);
    clocks(1);
    raise(6);
    clocks(2);
    drop(2);
    clocks(2);
    raise(2);
    clocks(2);
    release_final(1);
    wait_owner(4);
    drop(4);
    release_final(4);
    wait_owner(6);
    drop(6);
    release_final(6);
    wait_owner(2);
    drop(2);
    release_final(2);
    clocks(3);
    close_test("withdraw", errors_at_start);
  endtask

  // the bit falls in the clock the grant is decided: the grant stands until the buffer
  // release of the withdrawn read, and final records of other buffers leave it alone
  task automatic test_race();
    int errors_at_start;
    errors_at_start = errors;
    raise(7);
    wait_owner(7);
    drop(7);
    raise(3);
    clocks(3);
    release_final(7);
    clocks(1);
    drop(3);
    clocks(1);
    check(owner_now() == 3, "race: grant not decided on the last clock of the request");
    raise(5);
    clocks(5);
    release_final(2);
    release_buffer(6);
    clocks(2);
    check(owner_now() == 3, "race: grant dropped by another buffer's release");
    release_buffer(3);
    wait_owner(5);
    drop(5);
    release_final(5);
    clocks(3);
    close_test("grant_withdraw_race", errors_at_start);
  endtask

  // a bit still high when its grant is released is not a new request, so the store goes to
  // the next waiter and the held bit is granted again only after it falls and rises
  task automatic test_held_bit();
    int errors_at_start;
    errors_at_start = errors;
    raise(1);
    wait_owner(1);
    clocks(4);
    release_final(1);
    clocks(3);
    check(owner_now() == -1, "held bit granted twice");
    raise(0);
    wait_owner(0);
    drop(0);
    drop(1);
    clocks(1);
    raise(1);
    release_buffer(0);
    wait_owner(1);
    drop(1);
    release_buffer(1);
    clocks(3);
    close_test("held_bit", errors_at_start);
  endtask

  // random traffic: each context requests, is granted, drops its bit at dispatch and
  // releases by either rule, while some waiters withdraw, some withdrawals race their grant
  // and buffer releases of other reads go by
  task automatic test_random(input int cycles, input string name);
    int errors_at_start;
    int state[NUM_CTX];
    int timer[NUM_CTX];
    int grants_before;
    int races;
    bit busy;
    errors_at_start = errors;
    grants_before = grants_seen;
    races = 0;
    for (int i = 0; i < int'(NUM_CTX); i++) begin
      state[i] = 0;
      timer[i] = 0;
    end
    for (int cycle = 0; cycle < cycles + 10000; cycle++) begin
      int owner;
      int final_ctx;
      int release_ctx;
      @(negedge clk);
      owner = owner_now();
      final_ctx = -1;
      release_ctx = -1;
      busy = (owner >= 0);
      for (int i = 0; i < int'(NUM_CTX); i++) begin
        if (timer[i] > 0) timer[i]--;
        case (state[i])
          0: begin
            if (cycle < cycles && ($urandom % 100) < 3) begin
              raise(i);
              state[i] = 1;
            end else if (($urandom % 400) == 0 && release_ctx < 0) begin
              release_ctx = i;
            end
          end
          1: begin
            if (owner == i) begin
              state[i] = 2;
              timer[i] = $urandom % 4;
            end else if (($urandom % 100) == 0) begin
              // the bit falls just after the next edge, so a grant decided at that edge races it
              fork
                automatic int withdrawn = i;
                begin
                  @(posedge clk);
                  #1;
                  drop(withdrawn);
                end
              join_none
              state[i] = 5;
              timer[i] = 2;
            end
          end
          2: begin
            if (timer[i] == 0) begin
              drop(i);
              state[i] = 3;
              timer[i] = 5 + $urandom % 60;
            end
          end
          3: begin
            if (timer[i] == 0) begin
              if (($urandom % 2) == 0 && final_ctx < 0) begin
                final_ctx = i;
                state[i] = 4;
                timer[i] = 1 + $urandom % 8;
              end else if (release_ctx < 0) begin
                release_ctx = i;
                state[i] = 0;
              end
            end
          end
          4: begin
            if (timer[i] == 0 && release_ctx < 0) begin
              release_ctx = i;
              state[i] = 0;
            end
          end
          5: begin
            if (owner == i) begin
              races++;
              state[i] = 3;
              timer[i] = 2 + $urandom % 6;
            end else if (timer[i] == 0 && release_ctx < 0) begin
              release_ctx = i;
              state[i] = 0;
            end
          end
          default: state[i] = 0;
        endcase
        if (state[i] != 0) busy = 1'b1;
      end
      rrm_final_fire = (final_ctx >= 0);
      rrm_final = '0;
      if (final_ctx >= 0) begin
        rrm_final.ch = CH_W'(final_ctx / BUFS_PER_CH);
        rrm_final.buf_id = 1'(final_ctx % BUFS_PER_CH);
      end
      dmover_release_fire = (release_ctx >= 0);
      dmover_release = '0;
      if (release_ctx >= 0) begin
        dmover_release.ch = CH_W'(release_ctx / BUFS_PER_CH);
        dmover_release.buf_id = 1'(release_ctx % BUFS_PER_CH);
      end
      if (cycle >= cycles && !busy && release_ctx < 0 && final_ctx < 0) break;
    end
    @(negedge clk);
    rrm_final_fire = 1'b0;
    dmover_release_fire = 1'b0;
    clocks(3);
    check(owner_now() == -1 && sched_soft_req == '0, "requests or owner left after the drain");
    check(grants_seen - grants_before > cycles / 100, $sformatf(
          "only %0d grants", grants_seen - grants_before));
    $display("random grants %0d, grant and withdrawal races %0d", grants_seen - grants_before,
             races);
    close_test(name, errors_at_start);
  endtask

  // combine jobs of one owner, then loads by every decoder at once; with every ready high a
  // combine result comes 292 clocks after its job and word 0 of a load 3 clocks after the load
  localparam int COMBINE_CLOCKS = 292;
  localparam int LOAD_FIRST_WORD = 3;
  int loads_done[NUM_DEC];

  task automatic combine(input int ch, input int buf_id, input int slot, input bit strobe0);
    int waited;
    for (int j = 0; j < int'(LDPC_N); j++) begin
      logic b;
      b = pbuf_bit(ch, buf_id, slot, j);
      if (strobe0) begin
        exp_sign[slot][j] = b;
        exp_count[slot][j] = 3'd0;
      end else if (b != exp_sign[slot][j] && exp_count[slot][j] != 3'd7) begin
        exp_count[slot][j] = exp_count[slot][j] + 3'd1;
      end
    end
    ldpc_soft_comb = '0;
    ldpc_soft_comb.ch = CH_W'(ch);
    ldpc_soft_comb.buf_id = 1'(buf_id);
    ldpc_soft_comb.slot = SLOT_W'(slot);
    ldpc_soft_comb.kind = LDPC_COMBINE;
    ldpc_soft_comb.strobe0 = strobe0;
    ldpc_soft_comb_valid = 1'b1;
    do @(posedge clk); while (!soft_ldpc_comb_ready);
    @(negedge clk);
    ldpc_soft_comb_valid = 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(soft_ldpc_comb_done_valid && ldpc_soft_comb_done_ready) && waited < 5000);
    if (pbuf_ready_pct == 100 && done_ready_pct == 100) begin
      check(waited == COMBINE_CLOCKS, $sformatf("combine took %0d clocks", waited));
    end
    check(soft_ldpc_comb_done_valid, "combine result missing");
    check(soft_ldpc_comb_done.ch == CH_W'(ch) && soft_ldpc_comb_done.buf_id == 1'(buf_id) &&
          soft_ldpc_comb_done.slot == SLOT_W'(slot) && soft_ldpc_comb_done.kind == LDPC_COMBINE &&
          soft_ldpc_comb_done.fail && soft_ldpc_comb_done.iterations == '0 &&
          soft_ldpc_comb_done.corrected == '0, "combine result fields");
    @(negedge clk);
  endtask

  task automatic load_one(input int d, input int slot);
    int words;
    int waited;
    ldpc_soft_load_slot[d] = SLOT_W'(slot);
    ldpc_soft_load_valid[d] = 1'b1;
    do @(posedge clk); while (!soft_ldpc_load_ready[d]);
    @(negedge clk);
    ldpc_soft_load_valid[d] = 1'b0;
    ldpc_soft_load_slot[d] = SLOT_W'($urandom);
    words = 0;
    waited = 0;
    while (words < int'(SOFT_WORDS_PER_SLOT) && waited < 400) begin
      @(posedge clk);
      waited++;
      if (soft_ldpc_word_valid[d]) begin
        check(soft_ldpc_word == exp_word(slot, words), $sformatf(
              "decoder %0d slot %0d word %0d differs", d, slot, words));
        check(waited == words + LOAD_FIRST_WORD, $sformatf(
              "decoder %0d word %0d %0d clocks after the load", d, words, waited));
        words++;
      end
    end
    check(words == int'(SOFT_WORDS_PER_SLOT), $sformatf("decoder %0d got %0d words", d, words));
    @(negedge clk);
    check(!soft_ldpc_word_valid[d], "word after the end of a load");
    loads_done[d]++;
  endtask

  task automatic test_store(input int ch, input int buf_id, input int strobes, input int slots[$],
                            input string name);
    int errors_at_start;
    int ctx;
    errors_at_start = errors;
    ctx = ch * BUFS_PER_CH + buf_id;
    raise(ctx);
    wait_owner(ctx);
    drop(ctx);
    for (int k = 0; k <= strobes; k++) begin
      foreach (slots[n]) begin
        for (int w = 0; w < int'(WORDS_PER_SLOT); w++) begin
          for (int q = 0; q < WORD_BITS / 32; q++) begin
            pbuf_mem[ch][buf_id][slots[n]*WORDS_PER_SLOT+w][q*32+:32] = $urandom;
          end
        end
        // a quarter of the strobes repeat the center read in the first words
        if (k > 0 && ($urandom % 4) == 0) begin
          for (int j = 0; j < 1024; j++) begin
            logic [BUF_ADDR_W-1:0] word;
            int position;
            word = BUF_ADDR_W'(slots[n] * WORDS_PER_SLOT + j / WORD_BITS);
            position = ((j % WORD_BITS) / 8) * 8 + 7 - (j % 8);
            pbuf_mem[ch][buf_id][word][position] = exp_sign[slots[n]][j];
          end
        end
        combine(ch, buf_id, slots[n], k == 0);
      end
    end

    // every decoder loads every slot, all at once
    for (int d = 0; d < int'(NUM_DEC); d++) loads_done[d] = 0;
    for (int d = 0; d < int'(NUM_DEC); d++) begin
      fork
        automatic int dec = d;
        begin
          clocks($urandom % 5);
          foreach (slots[n]) begin
            load_one(dec, slots[(n + dec) % slots.size()]);
            clocks($urandom % 3);
          end
        end
      join_none
    end
    wait fork;
    for (int d = 0; d < int'(NUM_DEC); d++) begin
      check(loads_done[d] == slots.size(), $sformatf("decoder %0d loads %0d", d, loads_done[d]));
    end
    release_final(ctx);
    clocks(3);
    close_test(name, errors_at_start);
  endtask

  // soft decode commands: one job per slot of the mask, in ascending slot order
  pnf_ldpc_job_t exp_jobs[$];
  int            jobs_seen = 0;

  always @(posedge clk) begin
    if (rst_n && soft_ldpc_job_valid && ldpc_soft_job_ready) begin
      jobs_seen++;
      if (exp_jobs.size() == 0) begin
        check(0, "soft job without a command");
      end else begin
        check(soft_ldpc_job == exp_jobs[0], $sformatf(
              "soft job %h, expected %h", soft_ldpc_job, exp_jobs[0]));
        void'(exp_jobs.pop_front());
      end
    end
  end

  task automatic test_jobs(input int ch, input int buf_id, input int commands);
    int errors_at_start;
    int ctx;
    int waited;
    errors_at_start = errors;
    ctx = ch * BUFS_PER_CH + buf_id;
    job_ready_pct = 60;
    raise(ctx);
    wait_owner(ctx);
    drop(ctx);
    for (int c = 0; c < commands; c++) begin
      pnf_soft_dec_cmd_t command;
      command = '0;
      command.ch = CH_W'(ch);
      command.buf_id = 1'(buf_id);
      case (c)
        0: command.slot_mask = 16'hffff;
        1: command.slot_mask = 16'h8001;
        2: command.slot_mask = 16'h0000;
        3: command.slot_mask = 16'h0020;
        default: command.slot_mask = 16'($urandom);
      endcase
      for (int m = 0; m < int'(SOFT_NUM_MAG); m++) command.soft_mag[m] = 3'($urandom);
      command.iter_limit = LDPC_ITER_W'($urandom);
      for (int s = 0; s < int'(SLOTS_PER_PAGE); s++) begin
        if (command.slot_mask[s]) begin
          pnf_ldpc_job_t job;
          job = '0;
          job.ch = command.ch;
          job.buf_id = command.buf_id;
          job.slot = SLOT_W'(s);
          job.kind = LDPC_SOFT;
          job.iter_limit = command.iter_limit;
          job.soft_mag = command.soft_mag;
          exp_jobs.push_back(job);
        end
      end
      rrm_soft_dec = command;
      rrm_soft_dec_valid = 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!soft_rrm_dec_ready && waited < 200);
      check(soft_rrm_dec_ready, "soft decode command not taken");
      @(negedge clk);
      rrm_soft_dec_valid = 1'b0;
      clocks($urandom % 3);
    end
    waited = 0;
    while (exp_jobs.size() != 0 && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    check(exp_jobs.size() == 0, $sformatf("%0d soft jobs missing", exp_jobs.size()));
    release_buffer(ctx);
    job_ready_pct = 100;
    clocks(3);
    close_test("decode_jobs", errors_at_start);
  endtask

  // a reset in mid-traffic, and a request in the first clock after it
  task automatic test_reset();
    int errors_at_start;
    errors_at_start = errors;
    raise(2);
    raise(9 % NUM_CTX);
    clocks(3);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    idle_inputs();
    #1;
    check(soft_sched_grant == '0 && !soft_rrm_dec_ready && !soft_ldpc_comb_ready &&
          soft_ldpc_load_ready == '0, "ports open in reset");
    clocks(3);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    raise(4);
    @(negedge clk);
    check(soft_sched_grant == '0, "grant in the first clock after reset");
    wait_owner(4);
    drop(4);
    release_final(4);
    clocks(3);
    close_test("reset", errors_at_start);
  endtask

  initial begin
    int seed;
    int slots_a[$];
    int slots_b[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    for (int ch = 0; ch < int'(NUM_CH); ch++) begin
      for (int b = 0; b < int'(BUFS_PER_CH); b++) begin
        for (int w = 0; w < int'(BUF_WORDS); w++) pbuf_mem[ch][b][w] = '0;
      end
    end
    clocks(4);
    rst_n = 1'b1;
    clocks(2);

    test_order();
    test_withdraw();
    test_race();
    test_held_bit();
    test_random(20000, "random_grants");
    test_jobs(NUM_CH - 1, 1, 12);
    slots_a = '{0, 5, 15};
    test_store(1, 0, SOFT_LEN_MAX, slots_a, "store_six_strobes");
    slots_a = '{2, 7};
    test_store(0, 1, 9, slots_a, "store_count_saturates");
    pbuf_ready_pct = 30;
    done_ready_pct = 40;
    slots_b = '{3, 4, 9, 10, 11};
    test_store(NUM_CH - 1, 1, 2, slots_b, "store_backpressure");
    pbuf_ready_pct = 100;
    done_ready_pct = 100;
    test_reset();
    test_random(5000, "random_grants_after_reset");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

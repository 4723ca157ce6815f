module tb_bch_enc;
  import pnf_pkg::*;

  localparam int unsigned NUM_CH = RING_NUM_CH;
  localparam int unsigned NUM_ENCODERS = NUM_ENC;
  localparam int unsigned MSG_WORDS = DATA_WORDS_PER_SLOT + 1;
  localparam int unsigned TAIL_WORDS = WORDS_PER_SLOT - DATA_WORDS_PER_SLOT;
  localparam int unsigned VEC_WORDS = 1 + MSG_WORDS + TAIL_WORDS;
  localparam int unsigned MAX_VECTORS = 128;
  localparam int unsigned MEM_WORDS = NUM_CH * BUFS_PER_CH * BUF_WORDS;
  localparam int unsigned KEYS = NUM_CH * BUFS_PER_CH * SLOTS_PER_PAGE;
  localparam int unsigned RESET_ROUNDS = 6;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef struct {
    int unsigned vec;
    int unsigned key;
  } job_rec_t;

  logic clk;
  // the testbench also samples reset to ignore handshakes while it is asserted, and it starts
  // high so that asserting it at time 0 is an edge whatever the random initial state
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */

  logic                                       dmover_enc_job_valid;
  logic                                       enc_dmover_job_ready;
  pnf_ecc_job_t                               dmover_enc_job;
  logic                                       enc_dmover_done_valid;
  logic                                       dmover_enc_done_ready;
  pnf_ecc_job_t                               enc_dmover_done;
  logic          [NUM_CH-1:0]                 enc_pbuf_valid;
  logic          [NUM_CH-1:0]                 pbuf_enc_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                 enc_pbuf_req;
  logic          [NUM_CH-1:0]                 pbuf_enc_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0]  pbuf_enc_rdata;

  logic [WORD_BITS-1:0] vectors [1 + MAX_VECTORS * VEC_WORDS];
  logic [WORD_BITS-1:0] buffer_mem [MEM_WORDS];
  logic [WORD_BITS-1:0] expect_mem [MEM_WORDS];
  int unsigned          num_vectors;

  job_rec_t    pending[$];
  int          key_vec [KEYS];
  bit          key_active [KEYS];
  int unsigned key_start [KEYS];
  int unsigned job_gap;
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned jobs_done;
  bit          smooth;

  // page buffer model state
  logic [NUM_CH-1:0]                 read_stage_valid;
  logic [NUM_CH-1:0][WORD_BITS-1:0]  read_stage_data;
  int unsigned                       ready_left [NUM_CH];
  bit                                ready_low [NUM_CH];

  pnf_bch_enc_pool #(
    .NUM_CH      (NUM_CH),
    .NUM_ENCODERS(NUM_ENCODERS)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dmover_enc_job_valid (dmover_enc_job_valid),
    .enc_dmover_job_ready (enc_dmover_job_ready),
    .dmover_enc_job       (dmover_enc_job),
    .enc_dmover_done_valid(enc_dmover_done_valid),
    .dmover_enc_done_ready(dmover_enc_done_ready),
    .enc_dmover_done      (enc_dmover_done),
    .enc_pbuf_valid       (enc_pbuf_valid),
    .pbuf_enc_ready       (pbuf_enc_ready),
    .enc_pbuf_req         (enc_pbuf_req),
    .pbuf_enc_rvalid      (pbuf_enc_rvalid),
    .pbuf_enc_rdata       (pbuf_enc_rdata)
  );

  function automatic int unsigned mem_index(int unsigned ch, int unsigned buf_id, int unsigned addr);
    return (ch * BUFS_PER_CH + buf_id) * BUF_WORDS + addr;
  endfunction

  function automatic pnf_ecc_job_t job_of(job_rec_t rec);
    pnf_ecc_job_t job;
    job.ch = CH_W'(rec.key / (BUFS_PER_CH * SLOTS_PER_PAGE));
    job.buf_id = 1'((rec.key / SLOTS_PER_PAGE) % BUFS_PER_CH);
    job.slot = SLOT_W'(rec.key % SLOTS_PER_PAGE);
    job.t_level = T_LEVEL_W'(vectors[1 + rec.vec * VEC_WORDS]);
    return job;
  endfunction

  function automatic int unsigned key_of(logic [CH_W-1:0] ch, logic buf_id, logic [SLOT_W-1:0] slot);
    return (int'(ch) * BUFS_PER_CH + int'(buf_id)) * SLOTS_PER_PAGE + int'(slot);
  endfunction

  function automatic logic [WORD_BITS-1:0] random_word();
    logic [WORD_BITS-1:0] word;
    for (int part = 0; part < WORD_BITS / 32; part++) begin
      word[32*part+:32] = $urandom;
    end
    return word;
  endfunction

  function automatic bit key_in_use(int unsigned key);
    if (key_active[key]) begin
      return 1'b1;
    end
    foreach (pending[index]) begin
      if (pending[index].key == key) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // place a message in a free slot and queue its job
  task automatic queue_job(int unsigned vec);
    job_rec_t    rec;
    int unsigned base;
    int unsigned first;
    do begin
      rec.key = $urandom_range(KEYS - 1);
    end while (key_in_use(rec.key));
    rec.vec = vec;
    first = 1 + vec * VEC_WORDS + 1;
    base = rec.key * WORDS_PER_SLOT;
    for (int unsigned word = 0; word < WORDS_PER_SLOT; word++) begin
      buffer_mem[base+word] = random_word();
    end
    for (int unsigned word = 0; word < DATA_WORDS_PER_SLOT; word++) begin
      buffer_mem[base+word] = vectors[first+word];
      expect_mem[base+word] = vectors[first+word];
    end
    buffer_mem[base+DATA_WORDS_PER_SLOT][15:0] = vectors[first+DATA_WORDS_PER_SLOT][15:0];
    for (int unsigned word = 0; word < TAIL_WORDS; word++) begin
      expect_mem[base+DATA_WORDS_PER_SLOT+word] = vectors[first+MSG_WORDS+word];
    end
    key_vec[rec.key] = int'(vec);
    pending.push_back(rec);
  endtask

  task automatic wait_idle();
    while (pending.size() != 0 || key_active.sum() with (int'(item)) != 0) begin
      @(negedge clk);
    end
  endtask

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial forever begin
    @(posedge clk);
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles, %0d jobs done", cycle, jobs_done);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // job driver, the head of the queue is offered even in reset
  initial forever begin
    @(posedge clk);
    if (rst_n && dmover_enc_job_valid && enc_dmover_job_ready) begin
      key_active[pending[0].key] = 1'b1;
      key_start[pending[0].key] = cycle;
      void'(pending.pop_front());
      job_gap = $urandom_range(3) == 0 ? $urandom_range(12) : 0;
    end else if (job_gap != 0) begin
      job_gap = job_gap - 1;
    end
    if (pending.size() != 0 && job_gap == 0) begin
      dmover_enc_job_valid <= 1'b1;
      dmover_enc_job <= job_of(pending[0]);
    end else begin
      dmover_enc_job_valid <= 1'b0;
    end
  end

  // done monitor with back-pressure
  initial forever begin
    @(posedge clk);
    if (rst_n && enc_dmover_done_valid && dmover_enc_done_ready) begin
      int unsigned key;
      int unsigned base;
      bit          good;
      key = key_of(enc_dmover_done.ch, enc_dmover_done.buf_id, enc_dmover_done.slot);
      base = key * WORDS_PER_SLOT;
      good = key_active[key];
      for (int unsigned word = DATA_WORDS_PER_SLOT; word < WORDS_PER_SLOT; word++) begin
        if (buffer_mem[base+word] !== expect_mem[base+word]) begin
          good = 1'b0;
          $display("  word %0d got %h", word, buffer_mem[base+word]);
          $display("  word %0d exp %h", word, expect_mem[base+word]);
        end
      end
      if (good) begin
        passed++;
        $display("PASS job ch %0d buf %0d slot %0d t_level %0d clocks %0d", enc_dmover_done.ch,
                 enc_dmover_done.buf_id, enc_dmover_done.slot, enc_dmover_done.t_level, cycle - key_start[key]);
      end else begin
        failed++;
        $display("FAIL job ch %0d buf %0d slot %0d t_level %0d active %0d", enc_dmover_done.ch,
                 enc_dmover_done.buf_id, enc_dmover_done.slot, enc_dmover_done.t_level, key_active[key]);
      end
      key_active[key] = 1'b0;
      jobs_done++;
    end
    dmover_enc_done_ready <= smooth || $urandom_range(3) != 0;
  end

  // page buffer ports, reads return two clocks after acceptance
  initial forever begin
    @(posedge clk or negedge rst_n);
    if (!rst_n) begin
      pbuf_enc_ready <= '0;
      read_stage_valid <= '0;
      pbuf_enc_rvalid <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        int unsigned index;
        index = mem_index(ch, int'(enc_pbuf_req[ch].buf_id), int'(enc_pbuf_req[ch].addr));
        read_stage_valid[ch] <= 1'b0;
        if (enc_pbuf_valid[ch] && pbuf_enc_ready[ch]) begin
          if (enc_pbuf_req[ch].we) begin
            if (!key_active[index / WORDS_PER_SLOT] || index % WORDS_PER_SLOT < DATA_WORDS_PER_SLOT) begin
              failed++;
              $display("FAIL write outside an active slot tail, ch %0d addr %0d", ch, enc_pbuf_req[ch].addr);
            end
            buffer_mem[index] <= enc_pbuf_req[ch].wdata;
          end else begin
            read_stage_valid[ch] <= 1'b1;
            read_stage_data[ch] <= buffer_mem[index];
          end
        end
        pbuf_enc_rvalid[ch] <= read_stage_valid[ch];
        pbuf_enc_rdata[ch] <= read_stage_valid[ch] ? read_stage_data[ch] : random_word();
        if (ready_left[ch] == 0) begin
          ready_low[ch] = $urandom_range(4) == 0;
          ready_left[ch] = ready_low[ch] ? $urandom_range(40, 1) : $urandom_range(60, 1);
        end else begin
          ready_left[ch] = ready_left[ch] - 1;
        end
        pbuf_enc_ready[ch] <= smooth || (!ready_low[ch] && $urandom_range(7) != 0);
      end
    end
  end

  // outputs stay quiet in reset
  initial forever begin
    @(posedge clk);
    if (!rst_n && (enc_dmover_job_ready || enc_dmover_done_valid || enc_pbuf_valid != '0)) begin
      failed++;
      $display("FAIL output active in reset");
    end
  end

  initial begin
    string       path;
    int unsigned mismatches;
    void'($urandom(7));
    // +smooth removes back-pressure, to measure job latency
    smooth = $test$plusargs("smooth");
    if (!$value$plusargs("vectors=%s", path)) begin
      path = "vectors.hex";
    end
    $readmemh(path, vectors);
    num_vectors = int'(vectors[0]);
    if (num_vectors == 0 || num_vectors > MAX_VECTORS) begin
      $display("FAIL no vectors in %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    foreach (buffer_mem[index]) begin
      buffer_mem[index] = random_word();
      expect_mem[index] = buffer_mem[index];
    end
    foreach (key_active[key]) begin
      key_active[key] = 1'b0;
      key_vec[key] = -1;
    end
    passed = 0;
    failed = 0;
    cycle = 0;
    jobs_done = 0;
    job_gap = 0;
    dmover_enc_job_valid = 1'b0;
    dmover_enc_done_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // every vector once, in random slots
    for (int unsigned vec = 0; vec < num_vectors; vec++) begin
      queue_job(vec);
    end
    wait_idle();

    // reset under traffic, dropped jobs are queued again
    for (int unsigned round = 0; round < RESET_ROUNDS; round++) begin
      for (int unsigned count = 0; count < 6; count++) begin
        queue_job($urandom_range(num_vectors - 1));
      end
      repeat ($urandom_range(700, 20)) @(negedge clk);
      rst_n = 1'b0;
      foreach (key_active[key]) begin
        if (key_active[key]) begin
          job_rec_t rec;
          key_active[key] = 1'b0;
          rec.key = key;
          rec.vec = key_vec[key];
          pending.push_back(rec);
        end
      end
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      wait_idle();
    end

    // nothing outside the slot tails was written
    mismatches = 0;
    foreach (buffer_mem[index]) begin
      if (buffer_mem[index] !== expect_mem[index]) begin
        mismatches++;
      end
    end
    if (mismatches == 0) begin
      passed++;
      $display("PASS buffer image, %0d jobs", jobs_done);
    end else begin
      failed++;
      $display("FAIL buffer image, %0d words differ", mismatches);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

module tb_pnf_bch_dec_pool;
  import pnf_pkg::*;

  parameter int unsigned NUM_CH = RING_NUM_CH;
  parameter int unsigned NUM_DECODERS = RING_NUM_DEC;

  localparam int unsigned MAX_CASES = 1024;
  localparam int unsigned SLOT_BITS = SLOT_BYTES * 8;
  localparam int unsigned STALL_PCT = 3;
  localparam int unsigned STALL_MAX = 40;
  localparam int unsigned IDLE_LIMIT = 20000;
  localparam int unsigned FULL_LEVEL = 9;
  localparam int unsigned PERIOD_LIMIT = 144;
  localparam int unsigned LATENCY_LIMIT = 600;

  typedef logic [SLOT_BITS-1:0] slot_t;

  logic clk;
  logic rst_n;

  logic            job_valid;
  logic            job_ready;
  pnf_ecc_job_t    job;
  logic            result_valid;
  logic            result_ready;
  pnf_dec_result_t result;

  logic          [NUM_CH-1:0]                pbuf_valid;
  logic          [NUM_CH-1:0]                pbuf_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                pbuf_req;
  logic          [NUM_CH-1:0]                pbuf_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0] pbuf_rdata;

  pnf_bch_dec_pool #(
    .NUM_CH       (NUM_CH),
    .NUM_DECODERS (NUM_DECODERS)
  ) u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dmover_dec_job_valid    (job_valid),
    .dec_dmover_job_ready    (job_ready),
    .dmover_dec_job          (job),
    .dec_dmover_result_valid (result_valid),
    .dmover_dec_result_ready (result_ready),
    .dec_dmover_result       (result),
    .dec_pbuf_valid          (pbuf_valid),
    .pbuf_dec_ready          (pbuf_ready),
    .dec_pbuf_req            (pbuf_req),
    .pbuf_dec_rvalid         (pbuf_rvalid),
    .pbuf_dec_rdata          (pbuf_rdata)
  );

  // vectors
  int   num_cases;
  int   case_t_level [MAX_CASES];
  int   case_fail [MAX_CASES];
  int   case_corrected [MAX_CASES];
  slot_t case_received [MAX_CASES];
  slot_t case_expected [MAX_CASES];

  // page buffers and the expected contents
  logic [WORD_BITS-1:0] mem [NUM_CH][BUFS_PER_CH][BUF_WORDS];
  logic [WORD_BITS-1:0] shadow [NUM_CH][BUFS_PER_CH][BUF_WORDS];
  int   slot_case [NUM_CH][BUFS_PER_CH][SLOTS_PER_PAGE];
  longint slot_start [NUM_CH][BUFS_PER_CH][SLOTS_PER_PAGE];

  // page-buffer port model
  logic [NUM_CH-1:0]                 read_pipe_valid [PBUF_RD_LATENCY];
  logic [NUM_CH-1:0][WORD_BITS-1:0]  read_pipe_data [PBUF_RD_LATENCY];
  int   stall_left [NUM_CH];
  int   ready_pct;
  int   result_pct;
  int   job_pct;

  // bookkeeping
  int     passed;
  int     failed;
  int     dropped;
  int     in_flight;
  longint cycle;
  longint last_progress;
  int     queue [$];
  longint result_cycles [$];
  longint latency_max;
  longint latency_last;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic int code_bits(int t_level);
    return (t_level == FULL_LEVEL) ? MSG_BITS + 1001 : MSG_BITS + GF_M * T_STEP * t_level;
  endfunction

  function automatic int word_addr(int slot, int word);
    return slot * WORDS_PER_SLOT + word;
  endfunction

  // slot byte b sits in word b / 32, lane b % 32; vector byte 0 is the top byte
  function automatic logic [WORD_BITS-1:0] slot_word(slot_t value, int word);
    logic [WORD_BITS-1:0] data;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      data[8*lane +: 8] = value[SLOT_BITS - 8 - 8 * (WORD_BYTES * word + lane) +: 8];
    end
    return data;
  endfunction

  function automatic logic [WORD_BITS-1:0] codeword_lanes(int t_level, int word);
    logic [WORD_BITS-1:0] mask;
    int n;
    n = code_bits(t_level);
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        mask[8*lane + bit_index] = (8 * (WORD_BYTES * word + lane) + 7 - bit_index) < n;
      end
    end
    return mask;
  endfunction

  task automatic fail_line(string text);
    $display("FAIL %s (cycle %0d)", text, cycle);
    failed++;
  endtask

  task automatic load_vectors(string path);
    int fd;
    int count;
    int t_level;
    int fail;
    int corrected;
    slot_t received;
    slot_t expected;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL bch_dec vectors: cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    num_cases = 0;
    while (!$feof(fd) && (num_cases < MAX_CASES)) begin
      count = $fscanf(fd, "%d %d %d %h %h\n", t_level, fail, corrected, received, expected);
      if (count == 5) begin
        case_t_level[num_cases] = t_level;
        case_fail[num_cases] = fail;
        case_corrected[num_cases] = corrected;
        case_received[num_cases] = received;
        case_expected[num_cases] = expected;
        num_cases++;
      end
    end
    $fclose(fd);
  endtask

  task automatic fill_random();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int buffer = 0; buffer < BUFS_PER_CH; buffer++) begin
        for (int addr = 0; addr < BUF_WORDS; addr++) begin
          logic [WORD_BITS-1:0] data;
          for (int part = 0; part < WORD_BITS / 32; part++) begin
            data[32*part +: 32] = $urandom;
          end
          mem[ch][buffer][addr] = data;
          shadow[ch][buffer][addr] = data;
        end
        for (int slot = 0; slot < SLOTS_PER_PAGE; slot++) begin
          slot_case[ch][buffer][slot] = -1;
        end
      end
    end
  endtask

  // write a received slot and queue its job
  function automatic bit place_job(int index, output pnf_ecc_job_t placed);
    int ch;
    int buffer;
    int slot;
    ch = $urandom_range(NUM_CH - 1);
    buffer = $urandom_range(BUFS_PER_CH - 1);
    slot = $urandom_range(SLOTS_PER_PAGE - 1);
    if (slot_case[ch][buffer][slot] >= 0) begin
      return 1'b0;
    end
    for (int word = 0; word < WORDS_PER_SLOT; word++) begin
      mem[ch][buffer][word_addr(slot, word)] = slot_word(case_received[index], word);
      shadow[ch][buffer][word_addr(slot, word)] = slot_word(case_received[index], word);
    end
    slot_case[ch][buffer][slot] = index;
    placed.ch = CH_W'(ch);
    placed.buf_id = buffer[0];
    placed.slot = SLOT_W'(slot);
    placed.t_level = T_LEVEL_W'(case_t_level[index]);
    return 1'b1;
  endfunction

  task automatic check_result(pnf_dec_result_t got);
    int index;
    int ch;
    int buffer;
    int slot;
    int errors;
    string where;
    ch = int'(got.ch);
    buffer = int'(got.buf_id);
    slot = int'(got.slot);
    where = $sformatf("ch %0d buf %0d slot %0d", ch, buffer, slot);
    index = (ch < NUM_CH) ? slot_case[ch][buffer][slot] : -1;
    if (index < 0) begin
      fail_line($sformatf("bch_dec result for a slot with no job: %s", where));
      return;
    end
    latency_last = cycle - slot_start[ch][buffer][slot];
    latency_max = (latency_last > latency_max) ? latency_last : latency_max;
    errors = 0;
    if (int'(got.fail) != case_fail[index]) begin
      $display("  case %0d t_level %0d: fail %0d, galois %0d", index, case_t_level[index], got.fail,
               case_fail[index]);
      errors++;
    end
    if (int'(got.corrected) != case_corrected[index]) begin
      $display("  case %0d t_level %0d: corrected %0d, galois %0d", index, case_t_level[index],
               got.corrected, case_corrected[index]);
      errors++;
    end
    for (int word = 0; word < WORDS_PER_SLOT; word++) begin
      logic [WORD_BITS-1:0] want;
      want = slot_word(case_expected[index], word);
      if (mem[ch][buffer][word_addr(slot, word)] !== want) begin
        if (errors < 4) begin
          $display("  case %0d word %0d differs: %h", index, word, mem[ch][buffer][word_addr(slot, word)] ^ want);
        end
        errors++;
      end
      shadow[ch][buffer][word_addr(slot, word)] = want;
    end
    if (errors == 0) begin
      passed++;
    end else begin
      fail_line($sformatf("bch_dec case %0d (%s)", index, where));
    end
    result_cycles.push_back(cycle);
    slot_case[ch][buffer][slot] = -1;
    in_flight--;
    last_progress = cycle;
  endtask

  // port model, drivers and monitors on one clock edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < PBUF_RD_LATENCY; s++) begin
        read_pipe_valid[s] <= '0;
      end
      pbuf_ready <= '0;
      job_valid <= 1'b0;
      result_ready <= 1'b0;
    end else begin
      cycle++;

      // page-buffer ports
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (pbuf_valid[ch] && pbuf_ready[ch]) begin
          int slot;
          int word;
          int index;
          slot = int'(pbuf_req[ch].addr) / WORDS_PER_SLOT;
          word = int'(pbuf_req[ch].addr) % WORDS_PER_SLOT;
          index = (slot < SLOTS_PER_PAGE) ? slot_case[ch][pbuf_req[ch].buf_id][slot] : -1;
          if (index < 0) begin
            fail_line($sformatf("bch_dec access to ch %0d buf %0d word %0d with no job", ch,
                                pbuf_req[ch].buf_id, pbuf_req[ch].addr));
          end
          if (pbuf_req[ch].we) begin
            logic [WORD_BITS-1:0] change;
            change = pbuf_req[ch].wdata ^ mem[ch][pbuf_req[ch].buf_id][pbuf_req[ch].addr];
            if ((index >= 0) && ((change & ~codeword_lanes(case_t_level[index], word)) != '0)) begin
              fail_line($sformatf("bch_dec write outside the codeword, ch %0d word %0d", ch, pbuf_req[ch].addr));
            end
            mem[ch][pbuf_req[ch].buf_id][pbuf_req[ch].addr] = pbuf_req[ch].wdata;
          end
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        read_pipe_valid[0][ch] <= pbuf_valid[ch] && pbuf_ready[ch] && !pbuf_req[ch].we;
        read_pipe_data[0][ch] <= mem[ch][pbuf_req[ch].buf_id][pbuf_req[ch].addr];
      end
      for (int s = 1; s < PBUF_RD_LATENCY; s++) begin
        read_pipe_valid[s] <= read_pipe_valid[s-1];
        read_pipe_data[s] <= read_pipe_data[s-1];
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (stall_left[ch] > 0) begin
          stall_left[ch]--;
          pbuf_ready[ch] <= 1'b0;
        end else if ((ready_pct < 100) && ($urandom_range(99) < STALL_PCT)) begin
          stall_left[ch] = $urandom_range(STALL_MAX);
          pbuf_ready[ch] <= 1'b0;
        end else begin
          pbuf_ready[ch] <= $urandom_range(99) < ready_pct;
        end
      end

      // results
      if (result_valid && result_ready) begin
        check_result(result);
      end
      result_ready <= $urandom_range(99) < result_pct;

      // jobs
      if (job_valid && job_ready) begin
        slot_start[job.ch][job.buf_id][job.slot] = cycle;
        job_valid <= 1'b0;
        last_progress = cycle;
      end
      if ((!job_valid || job_ready) && (queue.size() != 0) && ($urandom_range(99) < job_pct)) begin
        pnf_ecc_job_t placed;
        if (place_job(queue[0], placed)) begin
          void'(queue.pop_front());
          job <= placed;
          job_valid <= 1'b1;
          in_flight++;
        end
      end
    end
  end

  assign pbuf_rvalid = read_pipe_valid[PBUF_RD_LATENCY-1];
  assign pbuf_rdata = read_pipe_data[PBUF_RD_LATENCY-1];

  // nothing leaves the pool while it is in reset
  always @(posedge clk) begin
    if (!rst_n && (job_ready || result_valid || (pbuf_valid != '0))) begin
      fail_line("bch_dec port active in reset");
    end
  end

  task automatic wait_drained(string phase);
    while ((queue.size() != 0) || (in_flight != 0)) begin
      @(posedge clk);
      if (cycle - last_progress > IDLE_LIMIT) begin
        fail_line($sformatf("bch_dec %s: no progress, %0d jobs in flight", phase, in_flight));
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endtask

  task automatic check_memory(string phase);
    int errors;
    errors = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int buffer = 0; buffer < BUFS_PER_CH; buffer++) begin
        for (int addr = 0; addr < BUF_WORDS; addr++) begin
          if (mem[ch][buffer][addr] !== shadow[ch][buffer][addr]) begin
            errors++;
          end
        end
      end
    end
    if (errors == 0) begin
      $display("PASS bch_dec %s: page buffers hold exactly the expected words", phase);
      passed++;
    end else begin
      fail_line($sformatf("bch_dec %s: %0d page-buffer words differ", phase, errors));
    end
  endtask

  // drop every job in flight and queue its case again at a new slot
  task automatic apply_reset(int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int buffer = 0; buffer < BUFS_PER_CH; buffer++) begin
        for (int slot = 0; slot < SLOTS_PER_PAGE; slot++) begin
          if (slot_case[ch][buffer][slot] >= 0) begin
            dropped++;
            queue.push_front(slot_case[ch][buffer][slot]);
            slot_case[ch][buffer][slot] = -1;
            for (int word = 0; word < WORDS_PER_SLOT; word++) begin
              shadow[ch][buffer][word_addr(slot, word)] = mem[ch][buffer][word_addr(slot, word)];
            end
          end
        end
      end
    end
    in_flight = 0;
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  initial begin
    string path;
    int seed;
    int reset_after;
    int total_cases;
    longint first;
    longint span;
    int jobs;
    int periods;
    int full_cases [$];

    passed = 0;
    failed = 0;
    dropped = 0;
    in_flight = 0;
    cycle = 0;
    last_progress = 0;
    latency_max = 0;
    job = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      stall_left[ch] = 0;
    end
    if (!$value$plusargs("vectors=%s", path)) begin
      path = "vectors.txt";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    load_vectors(path);
    total_cases = num_cases;
    $display("bch_dec: %0d cases, %0d channels, %0d decoders", num_cases, NUM_CH, NUM_DECODERS);
    fill_random();

    rst_n = 1'b0;
    ready_pct = 70;
    result_pct = 60;
    job_pct = 50;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random back-pressure, every case once, a reset part way through
    reset_after = num_cases / 2;
    for (int index = 0; index < reset_after; index++) begin
      queue.push_back(index);
    end
    wait_drained("first half");
    for (int index = reset_after; index < num_cases; index++) begin
      queue.push_back(index);
    end
    repeat (300 + $urandom_range(400)) @(posedge clk);
    $display("bch_dec: reset with %0d jobs in flight", in_flight);
    if (in_flight == 0) begin
      fail_line("bch_dec reset: no job in flight when reset was applied");
    end
    // the first job after reset is offered on the first clock
    job_pct = 100;
    apply_reset(3);
    @(posedge clk);
    job_pct = 50;
    wait_drained("after reset");
    check_memory("random traffic");
    $display("bch_dec: %0d jobs dropped by reset, largest latency %0d clocks", dropped, latency_max);

    // latency of a lone job with no back-pressure, the most corrections per level
    ready_pct = 100;
    result_pct = 100;
    job_pct = 100;
    for (int level = 1; level <= FULL_LEVEL; level++) begin
      int pick;
      pick = -1;
      for (int index = 0; index < num_cases; index++) begin
        if ((case_t_level[index] == level) && (case_fail[index] == 0)
            && ((pick < 0) || (case_corrected[index] > case_corrected[pick]))) begin
          pick = index;
        end
      end
      if (pick >= 0) begin
        queue.push_back(pick);
        wait_drained("latency");
        $display("bch_dec: t_level %0d, %0d corrected, %0d clocks from job to result", level,
                 case_corrected[pick], latency_last);
        if (latency_last > LATENCY_LIMIT) begin
          fail_line($sformatf("bch_dec latency above %0d clocks", LATENCY_LIMIT));
        end
        repeat (10) @(posedge clk);
      end
    end

    // throughput, full-strength codewords with no back-pressure
    for (int index = 0; index < num_cases; index++) begin
      if (case_t_level[index] == FULL_LEVEL) begin
        full_cases.push_back(index);
      end
    end
    if (full_cases.size() != 0) begin
      jobs = 8 * NUM_DECODERS;
      periods = jobs / NUM_DECODERS - 3;
      repeat (20) @(posedge clk);
      result_cycles.delete();
      for (int job_index = 0; job_index < jobs; job_index++) begin
        queue.push_back(full_cases[job_index % full_cases.size()]);
      end
      wait_drained("throughput");
      // any run of k * NUM_DECODERS results in steady state spans k periods
      first = result_cycles[2 * NUM_DECODERS];
      span = result_cycles[jobs - NUM_DECODERS] - first;
      $display("bch_dec: %0d clocks for %0d codewords per decoder at t = 72", span, periods);
      // results of different decoders can meet at the result port and slip a clock
      if (span <= longint'(PERIOD_LIMIT) * periods + NUM_DECODERS) begin
        $display("PASS bch_dec throughput");
        passed++;
      end else begin
        fail_line($sformatf("bch_dec throughput below one codeword per decoder every %0d clocks", PERIOD_LIMIT));
      end
      check_memory("throughput");
    end

    if (failed == 0) begin
      $display("PASS bch_dec %0d cases against galois", total_cases);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) begin
      limit = 2000000;
    end
    repeat (limit) @(posedge clk);
    $display("FAIL bch_dec watchdog after %0d clocks", limit);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

module tb_pnf_ldpc_dec;
  import pnf_pkg::*;

  localparam int unsigned MAX_JOBS = 1024;
  localparam int unsigned LOCATIONS = MAX_CH * BUFS_PER_CH * SLOTS_PER_PAGE;
  localparam int unsigned IDLE_LIMIT = 40000;
  localparam int unsigned KIND_SOFT = 3;

  typedef logic [WORD_BITS-1:0] word_t;

  logic clk;
  logic rst_n;

  logic             job_valid;
  logic             job_ready;
  pnf_ldpc_job_t    job;
  logic             pbuf_valid;
  logic             pbuf_ready;
  logic [CH_W-1:0]  pbuf_ch;
  pnf_pbuf_req_t    pbuf_req;
  logic             pbuf_rvalid;
  word_t            pbuf_rdata;
  logic             result_valid;
  logic             result_ready;
  pnf_ldpc_result_t result;
  logic              load_valid;
  logic              load_ready;
  logic [SLOT_W-1:0] load_slot;
  logic              word_valid;
  word_t             store_word;

  pnf_ldpc_dec u_dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pool_dec_job_valid    (job_valid),
    .dec_pool_job_ready    (job_ready),
    .pool_dec_job          (job),
    .dec_pbuf_valid        (pbuf_valid),
    .pbuf_dec_ready        (pbuf_ready),
    .dec_pbuf_ch           (pbuf_ch),
    .dec_pbuf_req          (pbuf_req),
    .pbuf_dec_rvalid       (pbuf_rvalid),
    .pbuf_dec_rdata        (pbuf_rdata),
    .dec_soft_load_valid   (load_valid),
    .soft_dec_load_ready   (load_ready),
    .dec_soft_load_slot    (load_slot),
    .soft_dec_word_valid   (word_valid),
    .soft_dec_word         (store_word),
    .dec_pool_result_valid (result_valid),
    .pool_dec_result_ready (result_ready),
    .dec_pool_result       (result)
  );

  // vectors
  int    num_jobs;
  int    job_kind [MAX_JOBS];
  int    job_mag [MAX_JOBS];
  int    job_limit [MAX_JOBS];
  int    job_fail [MAX_JOBS];
  int    job_iterations [MAX_JOBS];
  int    job_corrected [MAX_JOBS];
  int    job_errors [MAX_JOBS];
  longint job_written [MAX_JOBS];
  word_t job_in [MAX_JOBS][WORDS_PER_SLOT];
  word_t job_out [MAX_JOBS][WORDS_PER_SLOT];
  word_t job_store [MAX_JOBS][SOFT_WORDS_PER_SLOT];

  // page buffers and the jobs' writes
  word_t mem [MAX_CH][BUFS_PER_CH][BUF_WORDS];
  int    loc_job [LOCATIONS];
  bit    loc_written [LOCATIONS][WORDS_PER_SLOT];
  int    loc_writes [LOCATIONS];

  // page-buffer port model
  logic  read_pipe_valid [PBUF_RD_LATENCY];
  word_t read_pipe_data [PBUF_RD_LATENCY];
  int    waiting[$];
  int    gap_left;
  int    ready_pct;
  int    result_pct;
  int    gap_max;

  // soft store model
  int    soft_taken[$];
  int    load_job;
  int    words_left;
  int    load_pct;
  int    word_pct;
  int    soft_results;

  int     passed;
  int     failed;
  int     issued;
  int     returned;
  longint cycle;
  longint last_result;
  longint idle;
  int     seed;
  int     passes;
  string  vector_file;

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic int location(int index);
    return index % LOCATIONS;
  endfunction

  function automatic int loc_ch(int loc);
    return loc % MAX_CH;
  endfunction

  function automatic int loc_buf(int loc);
    return (loc / MAX_CH) % BUFS_PER_CH;
  endfunction

  function automatic int loc_slot(int loc);
    return loc / (MAX_CH * BUFS_PER_CH);
  endfunction

  task automatic copy_job(int from, int to);
    for (int w = 0; w < int'(WORDS_PER_SLOT); w++) begin
      job_in[to][w] = job_in[from][w];
      job_out[to][w] = job_out[from][w];
    end
    for (int w = 0; w < int'(SOFT_WORDS_PER_SLOT); w++) begin
      job_store[to][w] = job_store[from][w];
    end
    job_kind[to] = job_kind[from];
    job_mag[to] = job_mag[from];
    job_limit[to] = job_limit[from];
    job_fail[to] = job_fail[from];
    job_iterations[to] = job_iterations[from];
    job_corrected[to] = job_corrected[from];
    job_errors[to] = job_errors[from];
    job_written[to] = job_written[from];
  endtask

  // A reset drops the jobs in the decoder. Their slots keep whatever was written, and a later
  // write into them is reported as a write with no job.
  task automatic reset_at(string point, int from, ref int next);
    int     clocks;
    copy_job(from, next);
    waiting.push_back(next);
    next++;
    clocks = 0;
    while (clocks < int'(IDLE_LIMIT)) begin
      @(posedge clk);
      clocks++;
      if ((point == "load" && words_left == 70) || (point == "decode" && u_dut.core_ctl_busy)
          || (point == "write-back" && u_dut.wb_port_valid)) begin
        break;
      end
    end
    if (clocks == int'(IDLE_LIMIT)) begin
      failed++;
      $display("FAIL reset during %s: the point was never reached", point);
    end
    @(negedge clk);
    rst_n = 1'b0;
    waiting.delete();
    soft_taken.delete();
    job_valid = 1'b0;
    words_left = 0;
    for (int loc = 0; loc < int'(LOCATIONS); loc++) begin
      loc_job[loc] = -1;
    end
    repeat (PBUF_RD_LATENCY + 4) @(negedge clk);
    returned = issued;
    rst_n = 1'b1;

    // a soft job offered in the first clock after the reset
    copy_job(from, next);
    waiting.push_back(next);
    next++;
    clocks = 0;
    while ((waiting.size() != 0 || job_valid || returned < issued) && clocks < int'(IDLE_LIMIT)) begin
      @(posedge clk);
      clocks++;
    end
    if (clocks == int'(IDLE_LIMIT)) begin
      failed++;
      $display("FAIL reset during %s: the job after the reset did not finish", point);
    end
    $display("- reset during %s, the next job done %0d clocks after the reset", point, clocks);
  endtask

  function automatic int soft_count();
    int count;
    count = 0;
    for (int index = 0; index < num_jobs; index++) begin
      count += int'(job_kind[index] == int'(KIND_SOFT));
    end
    return count;
  endfunction

  task automatic read_vectors();
    int    fd;
    int    code;
    string tag;
    int    kind;
    int    mag;
    int    limit;
    int    fail;
    int    iterations;
    int    corrected;
    int    errors;
    longint written;
    word_t value;
    fd = $fopen(vector_file, "r");
    if (fd == 0) begin
      $display("FAIL vectors: cannot open %s", vector_file);
      $finish;
    end
    num_jobs = 0;
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) begin
        break;
      end
      if (tag != "job") begin
        $display("FAIL vectors: unexpected line tag %s", tag);
        $finish;
      end
      code = $fscanf(fd, "%d %d %d %d %d %d %d %d", kind, mag, limit, fail, iterations, corrected,
                     errors, written);
      if (code != 8 || num_jobs >= MAX_JOBS / 2) begin
        $display("FAIL vectors: bad job line %0d", num_jobs);
        $finish;
      end
      job_kind[num_jobs] = kind;
      job_mag[num_jobs] = mag;
      job_limit[num_jobs] = limit;
      job_fail[num_jobs] = fail;
      job_iterations[num_jobs] = iterations;
      job_corrected[num_jobs] = corrected;
      job_errors[num_jobs] = errors;
      job_written[num_jobs] = written;
      for (int w = 0; w < int'(WORDS_PER_SLOT); w++) begin
        code = $fscanf(fd, " in %h", value);
        if (code != 1) begin
          $display("FAIL vectors: bad input word %0d of job %0d", w, num_jobs);
          $finish;
        end
        job_in[num_jobs][w] = value;
      end
      for (int w = 0; w < int'(WORDS_PER_SLOT); w++) begin
        code = $fscanf(fd, " out %h", value);
        if (code != 1) begin
          $display("FAIL vectors: bad output word %0d of job %0d", w, num_jobs);
          $finish;
        end
        job_out[num_jobs][w] = value;
      end
      if (kind == int'(KIND_SOFT)) begin
        for (int w = 0; w < int'(SOFT_WORDS_PER_SLOT); w++) begin
          code = $fscanf(fd, " store %h", value);
          if (code != 1) begin
            $display("FAIL vectors: bad store word %0d of job %0d", w, num_jobs);
            $finish;
          end
          job_store[num_jobs][w] = value;
        end
      end
      num_jobs++;
    end
    $fclose(fd);
  endtask

  // page-buffer port: back-pressure on the request, reads answered after the fixed latency
  always @(posedge clk) begin
    int loc;
    int w;
    int index;
    cycle <= cycle + 1;
    pbuf_ready <= ($urandom_range(99) < ready_pct);
    for (int stage = PBUF_RD_LATENCY - 1; stage > 0; stage--) begin
      read_pipe_valid[stage] <= read_pipe_valid[stage-1];
      read_pipe_data[stage] <= read_pipe_data[stage-1];
    end
    read_pipe_valid[0] <= 1'b0;
    if (rst_n && pbuf_valid && pbuf_ready) begin
      if (pbuf_req.we) begin
        mem[pbuf_ch][pbuf_req.buf_id][pbuf_req.addr] = pbuf_req.wdata;
        loc = int'(pbuf_req.addr) / int'(WORDS_PER_SLOT) * MAX_CH * BUFS_PER_CH
              + int'(pbuf_req.buf_id) * MAX_CH + int'(pbuf_ch);
        w = int'(pbuf_req.addr) % int'(WORDS_PER_SLOT);
        index = loc_job[loc];
        if (index < 0) begin
          failed++;
          $display("FAIL write to ch %0d buf %0d word %0d with no job there", pbuf_ch,
                   pbuf_req.buf_id, pbuf_req.addr);
        end else begin
          if (loc_written[loc][w]) begin
            failed++;
            $display("FAIL job %0d: word %0d written twice", index, w);
          end
          loc_written[loc][w] = 1'b1;
          loc_writes[loc]++;
        end
      end else begin
        read_pipe_valid[0] <= 1'b1;
        read_pipe_data[0] <= mem[pbuf_ch][pbuf_req.buf_id][pbuf_req.addr];
      end
    end
    result_ready <= ($urandom_range(99) < result_pct);

    // jobs, each slot written into its page buffer as the job is offered
    if (rst_n && job_valid && job_ready) begin
      job_valid <= 1'b0;
      issued <= issued + 1;
      if (job.kind == LDPC_SOFT) begin
        soft_taken.push_back(issued);
      end
    end
    if (gap_left > 0) begin
      gap_left <= gap_left - 1;
    end else if (rst_n && (!job_valid || job_ready) && (waiting.size() != 0)) begin
      index = waiting.pop_front();
      loc = location(index);
      if (loc_job[loc] >= 0) begin
        $display("FAIL bench: location %0d still busy", loc);
        $finish;
      end
      loc_job[loc] = index;
      loc_writes[loc] = 0;
      for (int word = 0; word < int'(WORDS_PER_SLOT); word++) begin
        mem[loc_ch(loc)][loc_buf(loc)][loc_slot(loc)*WORDS_PER_SLOT+word] = job_in[index][word];
        loc_written[loc][word] = 1'b0;
      end
      job.ch <= CH_W'(loc_ch(loc));
      job.buf_id <= 1'(loc_buf(loc));
      job.slot <= SLOT_W'(loc_slot(loc));
      job.kind <= pnf_ldpc_kind_e'(job_kind[index]);
      job.iter_limit <= LDPC_ITER_W'(job_limit[index]);
      job.strobe0 <= 1'($urandom);
      // the setting of the other kind is random, because a job must not use it
      if (job_kind[index] == int'(KIND_SOFT)) begin
        job.hard_mag <= LDPC_MAG_W'($urandom);
        job.soft_mag <= pnf_soft_mag_t'(job_mag[index]);
      end else begin
        job.hard_mag <= LDPC_MAG_W'(job_mag[index]);
        job.soft_mag <= pnf_soft_mag_t'($urandom);
      end
      job_valid <= 1'b1;
      gap_left <= (gap_max > 0) ? $urandom_range(gap_max) : 0;
    end
  end

  // soft store: a load of the oldest soft job taken, then its words in order
  always @(posedge clk) begin
    int index;
    load_ready <= ($urandom_range(99) < load_pct);
    word_valid <= 1'b0;
    if (rst_n && (words_left > 0) && ($urandom_range(99) < word_pct)) begin
      word_valid <= 1'b1;
      store_word <= job_store[load_job][int'(SOFT_WORDS_PER_SLOT)-words_left];
      words_left <= words_left - 1;
    end
    if (rst_n && load_valid && load_ready) begin
      if (words_left != 0 || soft_taken.size() == 0) begin
        failed++;
        $display("FAIL soft load of slot %0d with no soft job waiting for it", load_slot);
      end else begin
        index = soft_taken.pop_front();
        load_job <= index;
        if (load_slot != SLOT_W'(loc_slot(location(index)))) begin
          failed++;
          $display("FAIL job %0d: soft load names slot %0d", index, load_slot);
        end
        words_left <= SOFT_WORDS_PER_SLOT;
      end
    end
  end

  assign pbuf_rvalid = read_pipe_valid[PBUF_RD_LATENCY-1];
  assign pbuf_rdata = read_pipe_data[PBUF_RD_LATENCY-1];

  // results, in job order
  task automatic check_result(int index);
    int    loc;
    bit    ok;
    bit    expect_write;
    ok = 1'b1;
    loc = location(index);
    if (result.ch != CH_W'(loc_ch(loc)) || result.buf_id != 1'(loc_buf(loc))
        || result.slot != SLOT_W'(loc_slot(loc)) || int'(result.kind) != job_kind[index]) begin
      ok = 1'b0;
      $display("FAIL job %0d: result names ch %0d buf %0d slot %0d kind %0d", index, result.ch,
               result.buf_id, result.slot, result.kind);
    end
    if (int'(result.fail) != job_fail[index] || int'(result.iterations) != job_iterations[index]
        || int'(result.corrected) != job_corrected[index]) begin
      ok = 1'b0;
      $display("FAIL job %0d (%0d errors, magnitude %0d, limit %0d): fail %0d iterations %0d corrected %0d, expected %0d %0d %0d",
               index, job_errors[index], job_mag[index], job_limit[index], result.fail,
               result.iterations, result.corrected, job_fail[index], job_iterations[index],
               job_corrected[index]);
    end
    for (int w = 0; w < int'(WORDS_PER_SLOT); w++) begin
      expect_write = job_written[index][w];
      if (loc_written[loc][w] != expect_write) begin
        ok = 1'b0;
        $display("FAIL job %0d: word %0d written %0d, expected %0d", index, w,
                 loc_written[loc][w], expect_write);
      end
      if (mem[loc_ch(loc)][loc_buf(loc)][loc_slot(loc)*WORDS_PER_SLOT+w] != job_out[index][w]) begin
        ok = 1'b0;
        $display("FAIL job %0d: word %0d holds the wrong data", index, w);
      end
    end
    if (job_kind[index] == int'(KIND_SOFT)) begin
      soft_results++;
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
    $display("- job %0d: %0d errors, %0d iterations, %0d clocks after the last result", index,
             job_errors[index], result.iterations, cycle - last_result);
    last_result = cycle;
    loc_job[loc] = -1;
  endtask

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) begin
      if (returned >= issued) begin
        failed++;
        $display("FAIL result with no job outstanding");
      end else begin
        check_result(returned);
      end
      returned <= returned + 1;
    end
  end

  // with a +run_ plusarg, only the runs it names
  function automatic bit selected(string name);
    return !$test$plusargs("run_") || $test$plusargs({"run_", name});
  endfunction

  // a run left out counts its jobs as returned, so that later job indices still match
  task automatic skip_pass(int first);
    issued = first + num_jobs;
    returned = first + num_jobs;
  endtask

  task automatic run_pass(string name, int first, int ready, int result_level, int gap,
                         int store_level);
    longint start;
    int     seen;
    start = cycle;
    load_pct = store_level;
    word_pct = store_level;
    ready_pct = ready;
    result_pct = result_level;
    gap_max = gap;
    for (int index = 0; index < num_jobs; index++) begin
      waiting.push_back(first + index);
    end
    // the limit counts clocks without a result
    idle = 0;
    seen = returned;
    while ((waiting.size() != 0 || job_valid || returned < issued) && idle < IDLE_LIMIT) begin
      @(posedge clk);
      idle = (returned != seen) ? 0 : idle + 1;
      seen = returned;
    end
    if (waiting.size() != 0 || job_valid || returned < issued) begin
      failed++;
      $display("FAIL %s: %0d results missing", name, issued - returned + waiting.size());
    end
    $display("- %s: %0d jobs in %0d clocks", name, num_jobs, cycle - start);
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_file)) begin
      $display("FAIL bench: no +vectors file");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    read_vectors();
    for (int loc = 0; loc < int'(LOCATIONS); loc++) begin
      loc_job[loc] = -1;
    end
    for (int stage = 0; stage < int'(PBUF_RD_LATENCY); stage++) begin
      read_pipe_valid[stage] = 1'b0;
    end
    passed = 0;
    failed = 0;
    issued = 0;
    returned = 0;
    cycle = 0;
    last_result = 0;
    ready_pct = 100;
    result_pct = 100;
    job_valid = 1'b0;
    gap_left = 0;
    load_ready = 1'b0;
    word_valid = 1'b0;
    words_left = 0;
    soft_results = 0;
    job = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // jobs of the second pass go to other locations, so they start from the same indices
    for (int index = 0; index < num_jobs; index++) begin
      for (int w = 0; w < int'(WORDS_PER_SLOT); w++) begin
        job_in[num_jobs+index][w] = job_in[index][w];
        job_out[num_jobs+index][w] = job_out[index][w];
      end
      job_kind[num_jobs+index] = job_kind[index];
      job_mag[num_jobs+index] = job_mag[index];
      job_limit[num_jobs+index] = job_limit[index];
      job_fail[num_jobs+index] = job_fail[index];
      job_iterations[num_jobs+index] = job_iterations[index];
      job_corrected[num_jobs+index] = job_corrected[index];
      job_errors[num_jobs+index] = job_errors[index];
      job_written[num_jobs+index] = job_written[index];
      for (int w = 0; w < int'(SOFT_WORDS_PER_SLOT); w++) begin
        job_store[num_jobs+index][w] = job_store[index][w];
      end
    end
    passes = 0;
    if (selected("back_to_back")) begin
      run_pass("back to back", 0, 100, 100, 0, 100);
      passes++;
    end else begin
      skip_pass(0);
    end
    if (selected("back_pressure")) begin
      run_pass("back-pressure", num_jobs, 40, 30, 30, 50);
      passes++;
    end else begin
      skip_pass(num_jobs);
    end
    if (soft_results != passes * soft_count()) begin
      failed++;
      $display("FAIL %0d soft results, expected %0d", soft_results, passes * soft_count());
    end

    // resets in the middle of a soft job
    if (selected("resets")) begin
      int from;
      int next;
      from = -1;
      for (int index = num_jobs - 1; index >= 0; index--) begin
        if (job_kind[index] == int'(KIND_SOFT) && job_fail[index] == 0
            && job_iterations[index] > 2) begin
          from = index;
        end
      end
      next = 2 * num_jobs;
      if (from < 0) begin
        failed++;
        $display("FAIL bench: no soft job that succeeds after more than two iterations");
      end else begin
        ready_pct = 100;
        result_pct = 100;
        gap_max = 0;
        load_pct = 100;
        word_pct = 100;
        reset_at("load", from, next);
        reset_at("decode", from, next);
        reset_at("write-back", from, next);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

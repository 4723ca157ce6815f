module tb_pnf_ldpc_pool #(
  parameter int unsigned NUM_CH = 8,
  parameter int unsigned NUM_DEC = 4
);
  import pnf_pkg::*;

  localparam int unsigned MAX_VECTORS = 256;
  localparam int unsigned LOCATIONS = NUM_CH * BUFS_PER_CH * SLOTS_PER_PAGE;
  localparam int unsigned PASS_LIMIT = 16;

  typedef logic [WORD_BITS-1:0] word_t;

  logic clk;

  `include "bench_check.svh"

  logic rst_n;

  logic                                       job_valid;
  logic                                       job_ready;
  pnf_ldpc_job_t                              job;
  logic                                       result_valid;
  logic                                       result_ready;
  pnf_ldpc_result_t                           result;
  logic          [NUM_CH-1:0]                 pbuf_valid;
  logic          [NUM_CH-1:0]                 pbuf_ready;
  pnf_pbuf_req_t [NUM_CH-1:0]                 pbuf_req;
  logic          [NUM_CH-1:0]                 pbuf_rvalid;
  logic          [NUM_CH-1:0][WORD_BITS-1:0]  pbuf_rdata;
  logic                                       comb_valid;
  logic                                       comb_ready;
  pnf_ldpc_job_t                              comb;
  logic                                       comb_done_valid;
  logic                                       comb_done_ready;
  pnf_ldpc_result_t                           comb_done;
  logic                                       store_pbuf_valid;
  logic                                       store_pbuf_ready;
  logic          [CH_W-1:0]                   store_pbuf_ch;
  pnf_pbuf_req_t                              store_pbuf_req;
  logic                                       store_pbuf_rvalid;
  word_t                                      store_pbuf_rdata;
  logic                                       soft_job_valid;
  logic                                       soft_job_ready;
  pnf_ldpc_job_t                              soft_job;
  logic          [NUM_DEC-1:0]                load_valid;
  logic          [NUM_DEC-1:0]                load_ready;
  logic          [NUM_DEC-1:0][SLOT_W-1:0]    load_slot;
  logic          [NUM_DEC-1:0]                word_valid;
  word_t                                      store_word;

  pnf_ldpc_dec_pool #(
    .NUM_CH      (NUM_CH),
    .NUM_DECODERS(NUM_DEC)
  ) u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dmover_ldpc_job_valid   (job_valid),
    .ldpc_dmover_job_ready   (job_ready),
    .dmover_ldpc_job         (job),
    .ldpc_dmover_result_valid(result_valid),
    .dmover_ldpc_result_ready(result_ready),
    .ldpc_dmover_result      (result),
    .ldpc_pbuf_valid         (pbuf_valid),
    .pbuf_ldpc_ready         (pbuf_ready),
    .ldpc_pbuf_req           (pbuf_req),
    .pbuf_ldpc_rvalid        (pbuf_rvalid),
    .pbuf_ldpc_rdata         (pbuf_rdata),
    .ldpc_soft_comb_valid     (comb_valid),
    .soft_ldpc_comb_ready     (comb_ready),
    .ldpc_soft_comb           (comb),
    .soft_ldpc_comb_done_valid(comb_done_valid),
    .ldpc_soft_comb_done_ready(comb_done_ready),
    .soft_ldpc_comb_done      (comb_done),
    .soft_ldpc_pbuf_valid     (store_pbuf_valid),
    .ldpc_soft_pbuf_ready     (store_pbuf_ready),
    .soft_ldpc_pbuf_ch        (store_pbuf_ch),
    .soft_ldpc_pbuf_req       (store_pbuf_req),
    .ldpc_soft_pbuf_rvalid    (store_pbuf_rvalid),
    .ldpc_soft_pbuf_rdata     (store_pbuf_rdata),
    .soft_ldpc_job_valid      (soft_job_valid),
    .ldpc_soft_job_ready      (soft_job_ready),
    .soft_ldpc_job            (soft_job),
    .ldpc_soft_load_valid     (load_valid),
    .soft_ldpc_load_ready     (load_ready),
    .ldpc_soft_load_slot      (load_slot),
    .soft_ldpc_word_valid     (word_valid),
    .soft_ldpc_word           (store_word)
  );

  // vectors of the reference model
  int    num_vectors;
  int    vec_limit [MAX_VECTORS];
  int    vec_mag [MAX_VECTORS];
  int    vec_ok [MAX_VECTORS];
  int    vec_iterations [MAX_VECTORS];
  int    vec_corrected [MAX_VECTORS];
  word_t vec_in [MAX_VECTORS][WORDS_PER_SLOT];
  word_t vec_out [MAX_VECTORS][WORDS_PER_SLOT];

  // soft decode vectors of the reference model
  int    num_soft;
  int    soft_limit [MAX_VECTORS];
  int    soft_mag [MAX_VECTORS];
  int    soft_ok [MAX_VECTORS];
  int    soft_iterations [MAX_VECTORS];
  int    soft_corrected [MAX_VECTORS];
  word_t soft_in [MAX_VECTORS][WORDS_PER_SLOT];
  word_t soft_out [MAX_VECTORS][WORDS_PER_SLOT];
  word_t soft_store [MAX_VECTORS][SOFT_WORDS_PER_SLOT];

  // page buffers, and the job that owns each slot
  word_t         mem [NUM_CH][BUFS_PER_CH][BUF_WORDS];
  bit            loc_busy [LOCATIONS];
  int            loc_vector [LOCATIONS];
  pnf_ldpc_kind_e loc_kind [LOCATIONS];

  // port model
  int          ready_percent;
  int          result_percent;
  word_t       read_pipe [NUM_CH][PBUF_RD_LATENCY];
  bit          read_pipe_valid [NUM_CH][PBUF_RD_LATENCY];
  int          misrouted;

  // job order, seen at the decoders
  pnf_ldpc_job_t first_order [$];
  pnf_ldpc_job_t recovery_order [$];
  int            recovery_passes [$];
  int            max_passes;
  int            order_errors;
  int            dispatched_first;
  int            dispatched_recovery;

  // soft store model: combine reads, soft loads and the owner's slots
  int          combine_percent;
  int          store_percent;
  bit          combine_active;
  pnf_ldpc_job_t combine_job;
  int          combine_issued;
  int          combine_returned;
  word_t       combine_expect [$];
  int          combines_done;
  int          combines_issued;
  int          store_errors;
  bit          load_active;
  int          load_decoder;
  int          load_left;
  int          load_vector;
  int          loads_served;
  int          soft_owner_ch;
  int          soft_owner_buf;
  int          soft_slot_vector [SLOTS_PER_PAGE];
  int          soft_issued;
  int          soft_checked;

  int issued;
  int finished;
  int result_errors;
  int data_errors;
  int recovery_issued;
  int seed;
  longint unsigned hold_until;

  // results held back until hold_until
  always @(posedge clk) begin
    if (hold_until != 0 && cycle >= hold_until) begin
      result_percent = 60;
      hold_until = 0;
    end
  end

  function automatic int loc_of(input logic [CH_W-1:0] ch, input logic buf_id,
                                input logic [SLOT_W-1:0] slot);
    return (int'(ch) * BUFS_PER_CH + int'(buf_id)) * SLOTS_PER_PAGE + int'(slot);
  endfunction

  task automatic load_vectors(input string path);
    int fd;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    code = $fscanf(fd, "%d\n", num_vectors);
    if (code != 1 || num_vectors < 1 || num_vectors > MAX_VECTORS) begin
      $display("FAIL vector count in %s", path);
      $finish;
    end
    for (int v = 0; v < num_vectors; v++) begin
      code = $fscanf(fd, "%d %d %d %d %d\n", vec_limit[v], vec_mag[v], vec_ok[v],
                     vec_iterations[v], vec_corrected[v]);
      if (code != 5) begin
        $display("FAIL vector %0d header in %s", v, path);
        $finish;
      end
      for (int w = 0; w < WORDS_PER_SLOT; w++) begin
        code = $fscanf(fd, "%h\n", vec_in[v][w]);
      end
      for (int w = 0; w < WORDS_PER_SLOT; w++) begin
        code = $fscanf(fd, "%h\n", vec_out[v][w]);
        if (code != 1) begin
          $display("FAIL vector %0d words in %s", v, path);
          $finish;
        end
      end
    end
    $fclose(fd);
  endtask

  task automatic load_soft_vectors(input string path);
    int fd;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    code = $fscanf(fd, "%d\n", num_soft);
    if (code != 1 || num_soft < 1 || num_soft > SLOTS_PER_PAGE) begin
      $display("FAIL soft vector count in %s", path);
      $finish;
    end
    for (int v = 0; v < num_soft; v++) begin
      code = $fscanf(fd, "%d %d %d %d %d\n", soft_limit[v], soft_mag[v], soft_ok[v],
                     soft_iterations[v], soft_corrected[v]);
      if (code != 5) begin
        $display("FAIL soft vector %0d header in %s", v, path);
        $finish;
      end
      for (int w = 0; w < WORDS_PER_SLOT; w++) begin
        code = $fscanf(fd, "%h\n", soft_in[v][w]);
      end
      for (int w = 0; w < WORDS_PER_SLOT; w++) begin
        code = $fscanf(fd, "%h\n", soft_out[v][w]);
      end
      for (int w = 0; w < SOFT_WORDS_PER_SLOT; w++) begin
        code = $fscanf(fd, "%h\n", soft_store[v][w]);
        if (code != 1) begin
          $display("FAIL soft vector %0d words in %s", v, path);
          $finish;
        end
      end
    end
    $fclose(fd);
  endtask

  // page-buffer ports: random ready, data PBUF_RD_LATENCY clocks after acceptance
  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int s = PBUF_RD_LATENCY - 1; s > 0; s--) begin
        read_pipe[ch][s] <= read_pipe[ch][s-1];
        read_pipe_valid[ch][s] <= read_pipe_valid[ch][s-1];
      end
      read_pipe_valid[ch][0] <= 1'b0;
      if (!rst_n) begin
        pbuf_ready[ch] <= 1'b0;
        for (int s = 0; s < PBUF_RD_LATENCY; s++) read_pipe_valid[ch][s] <= 1'b0;
      end else begin
        if (pbuf_valid[ch] && pbuf_ready[ch]) begin
          int loc;
          loc = loc_of(CH_W'(ch), pbuf_req[ch].buf_id, SLOT_W'(pbuf_req[ch].addr / WORDS_PER_SLOT));
          if (pbuf_req[ch].addr >= BUF_ADDR_W'(BUF_WORDS) || !loc_busy[loc]) begin
            misrouted++;
            $display("  request at channel %0d buffer %0d word %0d outside every job", ch,
                     pbuf_req[ch].buf_id, pbuf_req[ch].addr);
          end else if (pbuf_req[ch].we) begin
            mem[ch][pbuf_req[ch].buf_id][pbuf_req[ch].addr] = pbuf_req[ch].wdata;
          end else begin
            read_pipe[ch][0] <= mem[ch][pbuf_req[ch].buf_id][pbuf_req[ch].addr];
            read_pipe_valid[ch][0] <= 1'b1;
          end
        end
        pbuf_ready[ch] <= ($urandom_range(99) < ready_percent);
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pbuf_rvalid[ch] = read_pipe_valid[ch][PBUF_RD_LATENCY-1];
      pbuf_rdata[ch] = pbuf_rvalid[ch] ? read_pipe[ch][PBUF_RD_LATENCY-1] : 'x;
    end
  end

  // results against the reference model
  always @(posedge clk) begin
    if (!rst_n) begin
      result_ready <= 1'b0;
    end else begin
      if (result_valid && result_ready) begin
        int loc;
        int v;
        int ch;
        loc = loc_of(result.ch, result.buf_id, result.slot);
        if (!loc_busy[loc]) begin
          result_errors++;
          $display("  result for slot %0d without a job", loc);
        end else begin
          v = loc_vector[loc];
          ch = int'(result.ch);
          if (loc_kind[loc] == LDPC_SOFT) begin
            if (result.fail != !soft_ok[v] || int'(result.iterations) != soft_iterations[v]
                || int'(result.corrected) != soft_corrected[v] || result.kind != LDPC_SOFT) begin
              result_errors++;
              $display("  soft vector %0d: fail %0d iterations %0d corrected %0d kind %0d, expected %0d %0d %0d",
                       v, result.fail, result.iterations, result.corrected, result.kind,
                       !soft_ok[v], soft_iterations[v], soft_corrected[v]);
            end
            for (int w = 0; w < WORDS_PER_SLOT; w++) begin
              if (mem[ch][result.buf_id][int'(result.slot) * WORDS_PER_SLOT + w] !== soft_out[v][w]) begin
                data_errors++;
                $display("  soft vector %0d slot word %0d differs after the job", v, w);
              end
            end
            soft_checked++;
          end else if (loc_kind[loc] == LDPC_COMBINE) begin
            // a combine job comes back from the store as a failed slot, and nothing is written
            if (!result.fail || result.iterations != '0 || result.corrected != '0
                || result.kind != LDPC_COMBINE) begin
              result_errors++;
              $display("  combine job at slot %0d: fail %0d iterations %0d corrected %0d kind %0d",
                       loc, result.fail, result.iterations, result.corrected, result.kind);
            end
            for (int w = 0; w < WORDS_PER_SLOT; w++) begin
              if (mem[ch][result.buf_id][int'(result.slot) * WORDS_PER_SLOT + w] !== vec_in[v][w]) begin
                data_errors++;
                $display("  combine job at slot %0d: word %0d changed", loc, w);
              end
            end
          end else begin
            if (result.fail != !vec_ok[v] || int'(result.iterations) != vec_iterations[v]
                || int'(result.corrected) != vec_corrected[v] || result.kind != loc_kind[loc]) begin
              result_errors++;
              $display("  vector %0d: fail %0d iterations %0d corrected %0d kind %0d, expected %0d %0d %0d %0d",
                       v, result.fail, result.iterations, result.corrected, result.kind, !vec_ok[v],
                       vec_iterations[v], vec_corrected[v], loc_kind[loc]);
            end
            for (int w = 0; w < WORDS_PER_SLOT; w++) begin
              if (mem[ch][result.buf_id][int'(result.slot) * WORDS_PER_SLOT + w] !== vec_out[v][w]) begin
                data_errors++;
                $display("  vector %0d slot word %0d differs after the job", v, w);
              end
            end
          end
          loc_busy[loc] = 1'b0;
          finished++;
        end
      end
      result_ready <= ($urandom_range(99) < result_percent);
    end
  end

  // dispatch order: each class oldest first, a recovery job passed at most 16 times
  always @(posedge clk) begin
    if (rst_n) begin
      // A first-pass dispatch counts against every recovery job already waiting, whatever the
      // first-pass job's arrival, as the pool counts it. A recovery job that arrives in the same
      // clock is not passed by it.
      for (int d = 0; d < NUM_DEC; d++) begin
        if (u_dut.dec_job_valid[d] && u_dut.dec_job_ready[d]) begin
          pnf_ldpc_job_t taken;
          taken = u_dut.dispatch_job;
          if (taken.kind == LDPC_COMBINE) begin
            order_errors++;
            $display("  a combine job reached decoder %0d", d);
          end else if (taken.kind == LDPC_FIRST) begin
            if (first_order.size() == 0 || first_order[0] != taken) begin
              order_errors++;
            end else begin
              void'(first_order.pop_front());
            end
            foreach (recovery_passes[i]) begin
              recovery_passes[i]++;
              if (recovery_passes[i] > max_passes) max_passes = recovery_passes[i];
            end
            dispatched_first++;
          end else begin
            if (recovery_order.size() == 0 || recovery_order[0] != taken) begin
              order_errors++;
            end else begin
              void'(recovery_order.pop_front());
              void'(recovery_passes.pop_front());
            end
            dispatched_recovery++;
          end
        end
      end
      if (job_valid && job_ready) begin
        if (job.kind == LDPC_FIRST) begin
          first_order.push_back(job);
        end else if (job.kind != LDPC_COMBINE) begin
          recovery_order.push_back(job);
          recovery_passes.push_back(0);
        end
      end
      if (soft_job_valid && soft_job_ready) begin
        recovery_order.push_back(soft_job);
        recovery_passes.push_back(0);
      end
    end
  end

  // Soft store model. A combine job reads its slot through the store's page-buffer client and
  // comes back as a failed slot. A load is served one at a time, its words at random gaps.
  always @(posedge clk) begin
    if (!rst_n) begin
      comb_ready <= 1'b0;
      comb_done_valid <= 1'b0;
      store_pbuf_valid <= 1'b0;
      load_ready <= '0;
      word_valid <= '0;
      combine_active = 1'b0;
      load_active = 1'b0;
      combine_expect.delete();
    end else begin
      // combine jobs
      if (comb_valid && comb_ready) begin
        combine_active = 1'b1;
        combine_job = comb;
        combine_issued = 0;
        combine_returned = 0;
        if (comb.kind != LDPC_COMBINE) begin
          store_errors++;
          $display("  the store was given a job of kind %0d", comb.kind);
        end
      end
      comb_ready <= !combine_active && ($urandom_range(99) < combine_percent);

      if (store_pbuf_valid && store_pbuf_ready) begin
        combine_expect.push_back(mem[store_pbuf_ch][store_pbuf_req.buf_id][store_pbuf_req.addr]);
        combine_issued++;
        store_pbuf_valid <= 1'b0;
      end
      if (combine_active && (combine_issued < WORDS_PER_SLOT)
          && (!store_pbuf_valid || store_pbuf_ready) && ($urandom_range(99) < 70)) begin
        store_pbuf_valid <= 1'b1;
        store_pbuf_ch <= combine_job.ch;
        store_pbuf_req <= '{
          we: 1'b0,
          buf_id: combine_job.buf_id,
          addr: BUF_ADDR_W'(int'(combine_job.slot) * WORDS_PER_SLOT + combine_issued),
          wdata: '0
        };
      end
      if (store_pbuf_rvalid) begin
        if (combine_expect.size() == 0) begin
          store_errors++;
          $display("  store read data with no read outstanding");
        end else if (store_pbuf_rdata !== combine_expect.pop_front()) begin
          store_errors++;
          $display("  store read data of word %0d differ from the page buffer", combine_returned);
        end
        combine_returned++;
      end
      if (comb_done_valid && comb_done_ready) begin
        comb_done_valid <= 1'b0;
        combine_active = 1'b0;
        combines_done++;
      end else if (combine_active && !comb_done_valid && (combine_returned == WORDS_PER_SLOT)) begin
        comb_done_valid <= 1'b1;
        comb_done <= '{
          ch: combine_job.ch,
          buf_id: combine_job.buf_id,
          slot: combine_job.slot,
          kind: LDPC_COMBINE,
          fail: 1'b1,
          iterations: '0,
          corrected: '0
        };
      end

      // soft loads
      word_valid <= '0;
      for (int d = 0; d < NUM_DEC; d++) begin
        if (load_valid[d] && load_ready[d]) begin
          load_active = 1'b1;
          load_decoder = d;
          load_left = SOFT_WORDS_PER_SLOT;
          load_vector = soft_slot_vector[load_slot[d]];
          loads_served++;
          if (load_vector < 0) begin
            store_errors++;
            $display("  decoder %0d loads slot %0d, which has no soft job", d, load_slot[d]);
            load_vector = 0;
          end
        end
      end
      load_ready <= '0;
      if (!load_active && (load_ready == '0) && ($urandom_range(99) < store_percent)) begin
        for (int d = NUM_DEC - 1; d >= 0; d--) begin
          if (load_valid[d]) begin
            load_ready <= '0;
            load_ready[d] <= 1'b1;
          end
        end
      end
      if (load_active && ($urandom_range(99) < store_percent)) begin
        word_valid[load_decoder] <= 1'b1;
        store_word <= soft_store[load_vector][SOFT_WORDS_PER_SLOT-load_left];
        load_left--;
        if (load_left == 0) load_active = 1'b0;
      end
    end
  end

  // one soft decode job from the store into a slot of the owner's buffer
  task automatic issue_soft(input int v, input int slot);
    int loc;
    loc = loc_of(CH_W'(soft_owner_ch), 1'(soft_owner_buf), SLOT_W'(slot));
    while (loc_busy[loc]) @(posedge clk);
    for (int w = 0; w < WORDS_PER_SLOT; w++) begin
      mem[soft_owner_ch][soft_owner_buf][slot * WORDS_PER_SLOT + w] = soft_in[v][w];
    end
    loc_busy[loc] = 1'b1;
    loc_vector[loc] = v;
    loc_kind[loc] = LDPC_SOFT;
    soft_slot_vector[slot] = v;
    @(negedge clk);
    soft_job_valid = 1'b1;
    soft_job = '{
      ch: CH_W'(soft_owner_ch),
      buf_id: 1'(soft_owner_buf),
      slot: SLOT_W'(slot),
      kind: LDPC_SOFT,
      hard_mag: LDPC_MAG_W'($urandom),
      iter_limit: LDPC_ITER_W'(soft_limit[v]),
      strobe0: 1'b0,
      soft_mag: pnf_soft_mag_t'(soft_mag[v])
    };
    do @(posedge clk); while (!soft_job_ready);
    @(negedge clk);
    soft_job_valid = 1'b0;
    issued++;
    soft_issued++;
    recovery_issued++;
  endtask

  // one job into a free slot, its words loaded first
  task automatic issue(input int v, input pnf_ldpc_kind_e kind, input int choose_ch);
    int loc;
    int ch;
    int buf_id;
    int slot;
    do begin
      ch = (choose_ch >= 0) ? choose_ch : $urandom_range(NUM_CH - 1);
      buf_id = $urandom_range(1);
      slot = $urandom_range(SLOTS_PER_PAGE - 1);
      loc = loc_of(CH_W'(ch), 1'(buf_id), SLOT_W'(slot));
      if (loc_busy[loc]) @(posedge clk);
    end while (loc_busy[loc]);
    for (int w = 0; w < WORDS_PER_SLOT; w++) begin
      mem[ch][buf_id][slot * WORDS_PER_SLOT + w] = vec_in[v][w];
    end
    loc_busy[loc] = 1'b1;
    loc_vector[loc] = v;
    loc_kind[loc] = kind;
    if (kind == LDPC_COMBINE) combines_issued++;
    @(negedge clk);
    job_valid = 1'b1;
    job = '{
      ch: CH_W'(ch),
      buf_id: 1'(buf_id),
      slot: SLOT_W'(slot),
      kind: kind,
      hard_mag: LDPC_MAG_W'(vec_mag[v]),
      iter_limit: LDPC_ITER_W'(vec_limit[v])
    , strobe0: 1'b0, soft_mag: '0};
    do @(posedge clk); while (!job_ready);
    @(negedge clk);
    job_valid = 1'b0;
    issued++;
    if (kind == LDPC_RETRY) recovery_issued++;
  endtask

  task automatic wait_idle(input int limit);
    int clocks;
    clocks = 0;
    while (finished != issued && clocks < limit) begin
      @(posedge clk);
      clocks++;
    end
    check("drained", finished == issued, $sformatf("%0d of %0d jobs finished", finished, issued));
  endtask

  initial begin
    string path;
    string soft_path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", path) || !$value$plusargs("soft_vectors=%s", soft_path)) begin
      $display("FAIL no +vectors or +soft_vectors file");
      $finish;
    end
    void'($urandom(seed));
    load_vectors(path);
    load_soft_vectors(soft_path);
    soft_job_valid = 1'b0;
    soft_job = '0;
    combine_percent = 60;
    store_percent = 70;
    combines_done = 0;
    combines_issued = 0;
    store_errors = 0;
    loads_served = 0;
    soft_issued = 0;
    soft_checked = 0;
    soft_owner_ch = 0;
    soft_owner_buf = 0;
    for (int s = 0; s < SLOTS_PER_PAGE; s++) soft_slot_vector[s] = -1;
    for (int l = 0; l < LOCATIONS; l++) loc_busy[l] = 1'b0;
    job_valid = 1'b0;
    job = '0;
    ready_percent = 70;
    result_percent = 50;
    misrouted = 0;
    max_passes = 0;
    order_errors = 0;
    issued = 0;
    finished = 0;
    result_errors = 0;
    data_errors = 0;
    recovery_issued = 0;
    dispatched_first = 0;
    dispatched_recovery = 0;
    hold_until = 0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    issue(0, LDPC_FIRST, -1);

    // every vector once, kinds mixed, random back-pressure on every port
    for (int v = 1; v < num_vectors; v++) begin
      issue(v, ($urandom_range(99) < 30) ? LDPC_RETRY : LDPC_FIRST, -1);
      if ($urandom_range(3) == 0) repeat ($urandom_range(1, 40)) @(posedge clk);
    end
    wait_idle(2000000);
    check("mixed_results", result_errors == 0 && data_errors == 0,
          $sformatf("%0d result and %0d data errors", result_errors, data_errors));

    // A burst of first-pass jobs with two retry jobs early in it, results held back at first, so
    // the retry jobs wait behind a full first-pass queue and must go after 16 passes.
    result_percent = 0;
    hold_until = cycle + 3000;
    for (int k = 0; k < 12; k++) begin
      issue(k % num_vectors, LDPC_FIRST, -1);
    end
    issue(12 % num_vectors, LDPC_RETRY, -1);
    issue(13 % num_vectors, LDPC_RETRY, -1);
    for (int k = 0; k < 60; k++) begin
      issue((14 + k) % num_vectors, LDPC_FIRST, -1);
    end
    wait_idle(2000000);
    check("pass_bound", max_passes <= PASS_LIMIT, $sformatf("a recovery job passed %0d times", max_passes));
    check("pass_bound_reached", max_passes == PASS_LIMIT,
          $sformatf("largest pass count %0d, the burst must reach %0d", max_passes, PASS_LIMIT));

    // every job on one channel, so the decoders share one port, with a slow page buffer
    ready_percent = 25;
    result_percent = 80;
    for (int k = 0; k < 24; k++) begin
      issue(k % num_vectors, ($urandom_range(3) == 0) ? LDPC_RETRY : LDPC_FIRST, NUM_CH - 1);
    end
    wait_idle(2000000);

    // Combine jobs held at the store must not hold up hard jobs, which all finish meanwhile.
    combine_percent = 0;
    ready_percent = 70;
    result_percent = 60;
    for (int k = 0; k < 12; k++) begin
      issue(k % num_vectors, LDPC_COMBINE, k % NUM_CH);
    end
    begin
      int hard_start;
      int clocks;
      hard_start = finished;
      for (int k = 0; k < 16; k++) begin
        issue((k + 5) % num_vectors, (k % 4 == 3) ? LDPC_RETRY : LDPC_FIRST, -1);
      end
      clocks = 0;
      while (finished - hard_start < 16 && clocks < 200000) begin
        @(posedge clk);
        clocks++;
      end
      check("combine_apart", finished - hard_start == 16 && combines_done == 0,
            $sformatf("%0d of 16 hard jobs finished, %0d combine jobs done, while the store took none",
                      finished - hard_start, combines_done));
    end
    combine_percent = 60;
    wait_idle(2000000);

    // Soft decode jobs of one owner beside hard and combine jobs on every channel. The store
    // serves one load at a time, so decoders wait for their loads.
    soft_owner_ch = NUM_CH / 2;
    soft_owner_buf = 1;
    fork
      for (int v = 0; v < num_soft; v++) begin
        issue_soft(v, v);
        if ($urandom_range(1) == 0) repeat ($urandom_range(1, 200)) @(posedge clk);
      end
      for (int k = 0; k < 24; k++) begin
        issue(k % num_vectors, (k % 6 == 5) ? LDPC_COMBINE : ($urandom_range(99) < 30) ?
              LDPC_RETRY : LDPC_FIRST, -1);
      end
    join
    wait_idle(2000000);

    // The soft jobs wait behind a full first-pass queue and go after 16 passes, as retry jobs do.
    max_passes = 0;
    result_percent = 0;
    hold_until = cycle + 3000;
    for (int k = 0; k < 12; k++) begin
      issue(k % num_vectors, LDPC_FIRST, -1);
    end
    issue_soft(0, 0);
    issue_soft(1, 1);
    for (int k = 0; k < 60; k++) begin
      issue((14 + k) % num_vectors, LDPC_FIRST, -1);
    end
    wait_idle(2000000);
    check("soft_pass_bound", max_passes == PASS_LIMIT,
          $sformatf("largest pass count %0d with soft jobs, expected exactly %0d", max_passes,
                    PASS_LIMIT));

    // A reset while soft loads, combine reads and hard jobs are in flight drops every job in the
    // pool. Jobs offered in the first clock after it must then finish as usual.
    ready_percent = 70;
    result_percent = 60;
    combine_percent = 60;
    store_percent = 70;
    soft_owner_ch = 0;
    soft_owner_buf = 0;
    fork
      for (int v = 0; v < 4; v++) issue_soft(v, v);
      for (int k = 0; k < 6; k++) issue(k % num_vectors, (k % 3 == 0) ? LDPC_COMBINE : LDPC_FIRST, -1);
    join
    begin
      int clocks;
      clocks = 0;
      while (!(load_active && combine_active) && clocks < 100000) begin
        @(posedge clk);
        clocks++;
      end
      check("reset_point", load_active && combine_active,
            "no soft load and combine read were in flight together");
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (PBUF_RD_LATENCY + 4) @(negedge clk);
    for (int l = 0; l < LOCATIONS; l++) loc_busy[l] = 1'b0;
    for (int l = 0; l < SLOTS_PER_PAGE; l++) soft_slot_vector[l] = -1;
    first_order.delete();
    recovery_order.delete();
    recovery_passes.delete();
    finished = issued;
    combines_issued = combines_done;
    soft_issued = soft_checked;
    loads_served = soft_checked;
    recovery_issued = dispatched_recovery;
    rst_n = 1'b1;
    fork
      issue_soft(4, 4);
      begin
        issue(0, LDPC_COMBINE, -1);
        issue(1, LDPC_FIRST, -1);
      end
    join
    wait_idle(2000000);
    check("reset_quiet", misrouted == 0 && store_errors == 0,
          $sformatf("%0d requests outside a job and %0d store errors around the reset", misrouted,
                    store_errors));

    check("combine_done", combines_done == combines_issued,
          $sformatf("%0d combine jobs issued, %0d came back", combines_issued, combines_done));
    check("soft_done", soft_checked == soft_issued && soft_issued > 0,
          $sformatf("%0d soft jobs issued, %0d results checked", soft_issued, soft_checked));
    check("soft_loads", loads_served == soft_issued,
          $sformatf("%0d soft jobs, %0d loads served", soft_issued, loads_served));
    check("store_port", store_errors == 0, $sformatf("%0d soft store errors", store_errors));
    check("results", result_errors == 0, $sformatf("%0d results differ from the model", result_errors));
    check("slot_data", data_errors == 0, $sformatf("%0d slot words differ from the model", data_errors));
    check("routing", misrouted == 0, $sformatf("%0d requests outside their job's slot", misrouted));
    check("class_order", order_errors == 0, $sformatf("%0d dispatches out of class order", order_errors));
    check("recovery_seen", recovery_issued > 0 && dispatched_recovery == recovery_issued,
          $sformatf("%0d recovery jobs issued, %0d dispatched", recovery_issued, dispatched_recovery));
    $display("jobs %0d, recovery %0d, soft %0d, combine %0d, largest pass count %0d, cycles %0d",
             issued, recovery_issued, soft_issued, combines_issued, max_passes, cycle);
    if (failed == 0) $display("PASS tb_pnf_ldpc_pool %0d channels %0d decoders seed %0d", NUM_CH, NUM_DEC, seed);
    else $display("FAIL tb_pnf_ldpc_pool %0d channels %0d decoders seed %0d", NUM_CH, NUM_DEC, seed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    wait (cycle > 3000000);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

`timescale 1ns / 1ps

module tb_pnf_ring_if;

  import pnf_pkg::*;

  localparam logic [63:0] SQ_BASE = 64'h0000_0001_0000_0F40;
  localparam int unsigned SQ_SIZE = 13;
  localparam logic [63:0] CQ_BASE = 64'h0000_0002_0000_0010;
  localparam int unsigned CQ_SIZE = 5;
  localparam int unsigned NUM_CMDS = 400;

  logic clk;
  logic rst_n;

  logic            cfg_init_done;
  pnf_ring_cfg_t   cfg_ring;
  logic            cfg_sq_doorbell_valid;
  logic [15:0]     cfg_sq_doorbell_tail;
  logic            cfg_cq_doorbell_valid;
  logic [15:0]     cfg_cq_doorbell_head;
  logic [15:0]     ring_cfg_sq_head;
  logic [15:0]     ring_cfg_cq_tail;
  logic            ring_fe_desc_valid;
  logic            fe_ring_desc_ready;
  pnf_desc_t       ring_fe_desc;
  logic            fe_ring_cqe_valid;
  logic            ring_fe_cqe_ready;
  pnf_cqe_t        fe_ring_cqe;
  logic            ring_hmem_ar_valid;
  logic            hmem_ring_ar_ready;
  pnf_hmem_req_t   ring_hmem_ar;
  logic            hmem_ring_r_valid;
  logic            ring_hmem_r_ready;
  pnf_hmem_rdata_t hmem_ring_r;
  logic            ring_hmem_aw_valid;
  logic            hmem_ring_aw_ready;
  pnf_hmem_req_t   ring_hmem_aw;
  logic            ring_hmem_w_valid;
  logic            hmem_ring_w_ready;
  pnf_hmem_wdata_t ring_hmem_w;
  logic            hmem_ring_b_valid;
  logic            ring_hmem_b_ready;
  pnf_hmem_wresp_t hmem_ring_b;

  pnf_ring_if dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_init_done        (cfg_init_done),
    .cfg_ring             (cfg_ring),
    .cfg_sq_doorbell_valid(cfg_sq_doorbell_valid),
    .cfg_sq_doorbell_tail (cfg_sq_doorbell_tail),
    .cfg_cq_doorbell_valid(cfg_cq_doorbell_valid),
    .cfg_cq_doorbell_head (cfg_cq_doorbell_head),
    .ring_cfg_sq_head     (ring_cfg_sq_head),
    .ring_cfg_cq_tail     (ring_cfg_cq_tail),
    .ring_fe_desc_valid   (ring_fe_desc_valid),
    .fe_ring_desc_ready   (fe_ring_desc_ready),
    .ring_fe_desc         (ring_fe_desc),
    .fe_ring_cqe_valid    (fe_ring_cqe_valid),
    .ring_fe_cqe_ready    (ring_fe_cqe_ready),
    .fe_ring_cqe          (fe_ring_cqe),
    .ring_hmem_ar_valid   (ring_hmem_ar_valid),
    .hmem_ring_ar_ready   (hmem_ring_ar_ready),
    .ring_hmem_ar         (ring_hmem_ar),
    .hmem_ring_r_valid    (hmem_ring_r_valid),
    .ring_hmem_r_ready    (ring_hmem_r_ready),
    .hmem_ring_r          (hmem_ring_r),
    .ring_hmem_aw_valid   (ring_hmem_aw_valid),
    .hmem_ring_aw_ready   (hmem_ring_aw_ready),
    .ring_hmem_aw         (ring_hmem_aw),
    .ring_hmem_w_valid    (ring_hmem_w_valid),
    .hmem_ring_w_ready    (hmem_ring_w_ready),
    .ring_hmem_w          (ring_hmem_w),
    .hmem_ring_b_valid    (hmem_ring_b_valid),
    .ring_hmem_b_ready    (ring_hmem_b_ready),
    .hmem_ring_b          (hmem_ring_b)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(string name, bit ok, string detail = "");
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s %s (cycle %0d)", name, detail, cycle);
    end
  endtask

  // host memory, 32-byte words
  logic [255:0] mem [logic [58:0]];
  int           read_error_beat = -1;
  bit           write_error = 1'b0;
  int           beats_served = 0;
  int           burst_errors = 0;
  int           ar_count = 0;

  function automatic logic [255:0] mem_read(logic [63:0] addr);
    return mem.exists(addr[63:5]) ? mem[addr[63:5]] : '0;
  endfunction

  typedef struct {
    logic [63:0] addr;
    int          beats;
    int          delay;
  } burst_t;

  burst_t read_bursts [$];

  // fetch rules: one burst in flight, up to four whole descriptors from the fetch
  // pointer, never past the tail last rung or the end of the ring
  int open_bursts = 0;
  int fetch_next = 0;
  int doorbell_tail = 0;
  int fetch_errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      doorbell_tail = 0;
    end else if (cfg_sq_doorbell_valid) begin
      doorbell_tail = int'(cfg_sq_doorbell_tail);
    end
  end

  always @(posedge clk) begin
    hmem_ring_ar_ready <= ($urandom_range(0, 2) != 0);
    if (!rst_n) begin
      read_bursts.delete();
      hmem_ring_r_valid <= 1'b0;
      open_bursts = 0;
      fetch_next = 0;
    end else if (ring_hmem_ar_valid && hmem_ring_ar_ready) begin
      int index;
      int count;
      read_bursts.push_back('{addr: ring_hmem_ar.addr, beats: ring_hmem_ar.len + 1,
                              delay: $urandom_range(2, 20)});
      ar_count++;
      if ((ring_hmem_ar.addr[11:0] + 32 * (ring_hmem_ar.len + 1)) > 4096) burst_errors++;
      index = int'((ring_hmem_ar.addr - SQ_BASE) >> 6);
      count = (int'(ring_hmem_ar.len) + 1) / 2;
      if (open_bursts != 0 || ring_hmem_ar.len[0] != 1'b1 || count > 4 || index != fetch_next ||
          index + count > SQ_SIZE || (doorbell_tail - index + SQ_SIZE) % SQ_SIZE < count) begin
        fetch_errors++;
        if (fetch_errors < 4) begin
          $display("  fetch of %0d at %0d: next %0d, tail %0d, %0d open", count, index, fetch_next,
                   doorbell_tail, open_bursts);
        end
      end
      fetch_next = (index + count) % SQ_SIZE;
      open_bursts++;
    end
    if (hmem_ring_r_valid && ring_hmem_r_ready) begin
      hmem_ring_r_valid <= 1'b0;
      if (hmem_ring_r.last) open_bursts--;
    end
    if (rst_n && !(hmem_ring_r_valid && !ring_hmem_r_ready) && read_bursts.size() > 0) begin
      if (read_bursts[0].delay > 0) begin
        read_bursts[0].delay--;
      end else if ($urandom_range(0, 3) != 0) begin
        hmem_ring_r_valid <= 1'b1;
        hmem_ring_r.data <= mem_read(read_bursts[0].addr);
        hmem_ring_r.resp <= (beats_served == read_error_beat) ? 2'b10 : 2'b00;
        hmem_ring_r.id <= '0;
        hmem_ring_r.last <= (read_bursts[0].beats == 1);
        beats_served++;
        read_bursts[0].addr += 32;
        read_bursts[0].beats--;
        if (read_bursts[0].beats == 0) void'(read_bursts.pop_front());
      end
    end
  end

  // completion writes, address and data paired in order
  logic [63:0]     aw_addr_q [$];
  pnf_hmem_wdata_t w_data_q [$];
  int              b_pending = 0;
  int              b_delay = 0;
  int              strobe_errors = 0;

  always @(posedge clk) begin
    hmem_ring_aw_ready <= ($urandom_range(0, 2) != 0);
    hmem_ring_w_ready <= ($urandom_range(0, 2) != 0);
    if (ring_hmem_aw_valid && hmem_ring_aw_ready) aw_addr_q.push_back(ring_hmem_aw.addr);
    if (ring_hmem_w_valid && hmem_ring_w_ready) w_data_q.push_back(ring_hmem_w);
    if (aw_addr_q.size() > 0 && w_data_q.size() > 0) begin
      logic [255:0] word;
      logic [63:0] addr;
      pnf_hmem_wdata_t w;
      addr = aw_addr_q.pop_front();
      w = w_data_q.pop_front();
      if (w.strb != 32'h0000_FFFF && w.strb != 32'hFFFF_0000) strobe_errors++;
      if (!write_error) begin
        word = mem_read(addr);
        for (int b = 0; b < 32; b++) begin
          if (w.strb[b]) word[8 * b +: 8] = w.data[8 * b +: 8];
        end
        mem[addr[63:5]] = word;
      end
      b_pending++;
      b_delay = $urandom_range(1, 15);
    end
    if (!rst_n) begin
      hmem_ring_b_valid <= 1'b0;
      b_pending = 0;
      aw_addr_q.delete();
      w_data_q.delete();
    end else if (hmem_ring_b_valid && ring_hmem_b_ready) begin
      hmem_ring_b_valid <= 1'b0;
      b_pending--;
    end else if (!hmem_ring_b_valid && b_pending > 0) begin
      if (b_delay > 0) begin
        b_delay--;
      end else begin
        hmem_ring_b_valid <= 1'b1;
        hmem_ring_b.resp <= write_error ? 2'b10 : 2'b00;
        hmem_ring_b.id <= '0;
      end
    end
  end

  // software side: submission producer
  pnf_desc_t   written [$];
  int          sq_tail = 0;
  int          submitted = 0;
  bit          produce = 1'b0;
  int          wrap_doorbells = 0;
  bit          manual_sq_req = 1'b0;
  int          manual_sq_tail = 0;

  function automatic int sq_head();
    return int'(ring_cfg_sq_head[14:0]);
  endfunction

  task automatic write_desc(int index, pnf_desc_t d);
    logic [63:0] addr;
    addr = SQ_BASE + 64'(index * 64);
    mem[addr[63:5]] = d[255:0];
    mem[addr[63:5] + 1] = d[511:256];
  endtask

  // front end side: takes descriptors in order and posts a completion for each
  pnf_desc_t   expected_desc [$];
  pnf_cqe_t    cqe_queue [$];
  pnf_cqe_t    cqe_posted [$];
  int          cqe_accepted = 0;
  int          taken = 0;
  int          desc_errors = 0;
  bit          fe_take = 1'b1;
  int          fe_ready_percent = 60;

  always @(posedge clk) begin
    if (ring_fe_desc_valid && fe_ring_desc_ready) begin
      pnf_desc_t exp;
      exp = expected_desc.pop_front();
      if (ring_fe_desc != exp) begin
        desc_errors++;
        if (desc_errors < 4) $display("  descriptor %0d differs", taken);
      end
      taken++;
      cqe_queue.push_back('{rsvd3: '0, sq_head: '0, info: $urandom, fail_map: 16'($urandom),
                            max_corrected: 8'($urandom), retry_steps: 8'($urandom), phase: 1'b0,
                            rsvd0: '0, status: 4'($urandom), tag: 8'(taken),
                            cid: ring_fe_desc.cid});
    end
    fe_ring_desc_ready <= fe_take && ($urandom_range(0, 99) < fe_ready_percent);

    // a doorbell in the clock the head wraps
    cfg_sq_doorbell_valid <= 1'b0;
    if (manual_sq_req) begin
      cfg_sq_doorbell_valid <= 1'b1;
      cfg_sq_doorbell_tail <= 16'(manual_sq_tail);
      manual_sq_req = 1'b0;
    end else if (produce && submitted < NUM_CMDS) begin
      int free_slots;
      free_slots = (sq_head() + SQ_SIZE - sq_tail - 1) % SQ_SIZE;
      if (free_slots > 0 && ($urandom_range(0, 5) == 0 ||
          (sq_head() == SQ_SIZE - 1 && ring_fe_desc_valid && fe_take))) begin
        int count;
        pnf_desc_t d;
        count = $urandom_range(1, free_slots);
        if (count > NUM_CMDS - submitted) count = NUM_CMDS - submitted;
        for (int k = 0; k < count; k++) begin
          d = {16{$urandom}};
          d.cid = 16'(submitted);
          write_desc(sq_tail, d);
          expected_desc.push_back(d);
          sq_tail = (sq_tail + 1) % SQ_SIZE;
          submitted++;
        end
        if (sq_head() == SQ_SIZE - 1 && ring_fe_desc_valid) begin
          fe_ring_desc_ready <= 1'b1;
          wrap_doorbells++;
        end
        cfg_sq_doorbell_valid <= 1'b1;
        cfg_sq_doorbell_tail <= 16'(sq_tail);
      end
    end
  end

  // completion posting, payload held until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      fe_ring_cqe_valid <= 1'b0;
      cqe_queue.delete();
    end else if (fe_ring_cqe_valid && ring_fe_cqe_ready) begin
      cqe_accepted++;
      fe_ring_cqe_valid <= 1'b0;
    end else if (!fe_ring_cqe_valid && cqe_queue.size() > 0 && $urandom_range(0, 2) == 0) begin
      pnf_cqe_t next;
      next = cqe_queue.pop_front();
      cqe_posted.push_back(next);
      fe_ring_cqe_valid <= 1'b1;
      fe_ring_cqe <= next;
    end
  end

  // software side: completion consumer
  int  cq_head = 0;
  bit  cq_phase = 1'b1;
  int  consumed = 0;
  int  cqe_errors = 0;
  int  pending_doorbell = 0;
  bit  consume = 1'b1;
  bit  saw_full = 1'b0;

  always @(posedge clk) begin
    logic [63:0] addr;
    logic [255:0] word;
    pnf_cqe_t entry;
    cfg_cq_doorbell_valid <= 1'b0;
    if ((int'(ring_cfg_cq_tail[14:0]) + 1) % CQ_SIZE == cq_head) saw_full = 1'b1;
    if (consume && $urandom_range(0, 3) == 0) begin
      addr = CQ_BASE + 64'(cq_head * 16);
      word = mem_read(addr);
      entry = addr[4] ? word[255:128] : word[127:0];
      if (entry.phase == cq_phase) begin
        pnf_cqe_t exp;
        exp = cqe_posted.size() > 0 ? cqe_posted.pop_front() : '0;
        if (entry.cid != exp.cid || entry.tag != exp.tag || entry.status != exp.status ||
            entry.info != exp.info || entry.fail_map != exp.fail_map ||
            entry.retry_steps != exp.retry_steps || entry.max_corrected != exp.max_corrected ||
            entry.sq_head >= SQ_SIZE) begin
          cqe_errors++;
          if (cqe_errors < 4) $display("  completion %0d differs", consumed);
        end
        consumed++;
        cq_head = (cq_head + 1) % CQ_SIZE;
        if (cq_head == 0) cq_phase = !cq_phase;
        pending_doorbell++;
      end
    end
    if (pending_doorbell > 0 && (!consume || $urandom_range(0, 11) == 0)) begin
      cfg_cq_doorbell_valid <= 1'b1;
      cfg_cq_doorbell_head <= 16'(cq_head);
      pending_doorbell = 0;
    end
  end

  task automatic ring_sq(int tail);
    manual_sq_tail = tail;
    manual_sq_req = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_for(string name, int limit, ref int counter, input int target);
    int n;
    n = 0;
    while (counter < target && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(name, counter >= target, $sformatf("%0d of %0d", counter, target));
  endtask

  initial begin
    bit early;
    int head_before;
    int tail_before;
    int ar_before;
    int accepted_before;

    void'($urandom(32'h0000_2164));
    rst_n = 1'b0;
    cfg_init_done = 1'b0;
    cfg_ring = '{sq_base: SQ_BASE, sq_size: 16'(SQ_SIZE), cq_base: CQ_BASE, cq_size: 16'(CQ_SIZE)};
    cfg_sq_doorbell_valid = 1'b0;
    cfg_sq_doorbell_tail = '0;
    cfg_cq_doorbell_valid = 1'b0;
    cfg_cq_doorbell_head = '0;
    fe_ring_desc_ready = 1'b0;
    fe_ring_cqe_valid = 1'b0;
    fe_ring_cqe = '0;
    hmem_ring_ar_ready = 1'b0;
    hmem_ring_r_valid = 1'b0;
    hmem_ring_r = '0;
    hmem_ring_aw_ready = 1'b0;
    hmem_ring_w_ready = 1'b0;
    hmem_ring_b_valid = 1'b0;
    hmem_ring_b = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // nothing fetched before init, even with a doorbell
    produce = 1'b1;
    early = 1'b0;
    repeat (100) begin
      @(posedge clk);
      if (ring_hmem_ar_valid) early = 1'b1;
    end
    check("no_fetch_before_init", !early);
    cfg_init_done <= 1'b1;

    // normal traffic, both rings wrapping many times
    wait_for("all_descriptors", 200000, taken, NUM_CMDS);
    wait_for("all_completions", 200000, consumed, NUM_CMDS);

    // an entry can be seen in memory before its write response moves CQ_TAIL
    repeat (50) @(posedge clk);
    check("descriptors_in_order", desc_errors == 0, $sformatf("%0d errors", desc_errors));
    check("completions_in_order", cqe_errors == 0, $sformatf("%0d errors", cqe_errors));
    check("bursts_in_page", burst_errors == 0 && ar_count > 50, $sformatf("%0d bursts", ar_count));
    check("fetch_rules", fetch_errors == 0, $sformatf("%0d bad bursts", fetch_errors));
    check("cqe_strobes", strobe_errors == 0);
    check("sq_head_final", sq_head() == NUM_CMDS % SQ_SIZE && !ring_cfg_sq_head[15]);
    check("cq_tail_final", int'(ring_cfg_cq_tail[14:0]) == NUM_CMDS % CQ_SIZE && !ring_cfg_cq_tail[15]);
    check("doorbell_at_wrap", wrap_doorbells > 0, $sformatf("%0d", wrap_doorbells));
    check("cq_was_full", saw_full);

    // a full completion ring holds entries until the head doorbell
    consume = 1'b0;
    produce = 1'b0;
    submitted = 0;
    taken = 0;
    for (int k = 0; k < 6; k++) begin
      pnf_desc_t d;
      d = {16{$urandom}};
      write_desc(sq_tail, d);
      expected_desc.push_back(d);
      sq_tail = (sq_tail + 1) % SQ_SIZE;
    end
    accepted_before = cqe_accepted;
    ring_sq(sq_tail);
    repeat (2000) @(posedge clk);
    check("cq_full_holds", taken == 6 && cqe_accepted - accepted_before == CQ_SIZE - 1 &&
          fe_ring_cqe_valid && !ring_fe_cqe_ready,
          $sformatf("taken %0d written %0d", taken, cqe_accepted - accepted_before));
    consume = 1'b1;
    repeat (3000) @(posedge clk);
    check("cq_full_released", cqe_posted.size() == 0 && cqe_queue.size() == 0 && !fe_ring_cqe_valid);

    // read error on a descriptor fetch stops the submission ring
    fe_take = 1'b0;
    head_before = sq_head();
    for (int k = 0; k < 4; k++) begin
      pnf_desc_t d;
      d = {16{$urandom}};
      write_desc((sq_tail + k) % SQ_SIZE, d);
      if (k < 2) expected_desc.push_back(d);
    end
    read_error_beat = beats_served + 5;
    sq_tail = (sq_tail + 4) % SQ_SIZE;
    ring_sq(sq_tail);
    repeat (200) @(posedge clk);
    fe_take = 1'b1;
    repeat (200) @(posedge clk);
    ar_before = ar_count;
    check("sq_error_flag", ring_cfg_sq_head[15] == 1'b1);
    check("sq_error_head", sq_head() == (head_before + 2) % SQ_SIZE && expected_desc.size() == 0,
          $sformatf("head %0d before %0d", sq_head(), head_before));
    ring_sq((sq_tail + 1) % SQ_SIZE);
    repeat (200) @(posedge clk);
    check("sq_error_no_fetch", ar_count == ar_before);
    repeat (2000) @(posedge clk);

    // write error on a completion stops posting and keeps the entry
    write_error = 1'b1;
    accepted_before = cqe_accepted;
    tail_before = int'(ring_cfg_cq_tail[14:0]);
    cqe_queue.push_back('{rsvd3: '0, sq_head: '0, info: 0, fail_map: 0, max_corrected: 0,
                          retry_steps: 0, phase: 1'b0, rsvd0: '0, status: 0, tag: 8'hEE,
                          cid: 16'hEEEE});
    repeat (300) @(posedge clk);
    check("cq_error_flag", ring_cfg_cq_tail[15] == 1'b1 && int'(ring_cfg_cq_tail[14:0]) == tail_before);
    check("cq_error_entry_held", fe_ring_cqe_valid && cqe_posted.size() == 1 &&
          cqe_accepted == accepted_before);

    // reset clears both errors, and a doorbell in the first clock after reset is taken
    rst_n <= 1'b0;
    @(posedge clk);
    write_error = 1'b0;
    read_error_beat = -1;
    expected_desc.delete();
    cqe_posted.delete();
    for (int k = 0; k < CQ_SIZE; k++) mem.delete(CQ_BASE[63:5] + 59'(k / 2));
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    sq_tail = 0;
    cq_head = 0;
    cq_phase = 1'b1;
    for (int k = 0; k < 3; k++) begin
      pnf_desc_t d;
      d = {16{$urandom}};
      write_desc(k, d);
      expected_desc.push_back(d);
    end
    sq_tail = 3;
    manual_sq_tail = 3;
    manual_sq_req = 1'b1;
    @(posedge clk);
    check("after_reset_clean", !ring_cfg_sq_head[15] && !ring_cfg_cq_tail[15]);
    taken = 0;
    consumed = 0;
    wait_for("after_reset_descriptors", 5000, taken, 3);
    wait_for("after_reset_completions", 5000, consumed, 3);
    check("after_reset_data", desc_errors == 0 && cqe_errors == 0);
    check("fetch_rules_end", fetch_errors == 0, $sformatf("%0d bad bursts", fetch_errors));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS pnf_ring_if");
    $finish;
  end

  initial begin
    #30ms;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

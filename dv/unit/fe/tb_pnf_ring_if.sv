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
  logic            ring_fe_free_valid;
  logic [7:0]      ring_fe_free_tag;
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
    .ring_fe_free_valid(ring_fe_free_valid),
    .ring_fe_free_tag     (ring_fe_free_tag),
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

  `include "bench_check.svh"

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

  // completion writes, applied to memory when their response is sent
  class write_burst;
    logic [63:0]     addr;
    int              id;
    bit              error;
    longint unsigned due;
    pnf_hmem_wdata_t beats[$];
  endclass

  typedef struct {
    logic [63:0] addr;
    int          beats;
    int          id;
  } aw_t;

  aw_t             aw_queue [$];
  pnf_hmem_wdata_t w_queue [$];
  write_burst      b_waiting [$];
  int              write_latency = 0;
  bit              b_any_order = 1'b0;
  int              ready_percent = 67;
  int              error_burst = -1;
  int              entries_before_error = 0;
  int              aw_count = 0;
  int              bursts_seen = 0;
  int              strobe_errors = 0;
  int              burst_rule_errors = 0;
  int              burst_sizes [1:8];
  int              in_flight = 0;
  int              in_flight_max = 0;
  longint unsigned written_total = 0;
  longint unsigned released_total = 0;
  int              cq_size_now = CQ_SIZE;
  logic [63:0]     cq_base_now = CQ_BASE;

  function automatic void report_burst_rule(string what);
    burst_rule_errors++;
    if (burst_rule_errors < 6) $display("  burst %0d: %s", bursts_seen, what);
  endfunction

  // every entry of a burst must be the next one in ring order, inside the free space
  function automatic void check_burst(write_burst wb);
    int entries;
    entries = 0;
    if ((wb.addr[11:0] + 32 * wb.beats.size()) > 4096) report_burst_rule("crosses a 4 KiB page");
    for (int k = 0; k < wb.beats.size(); k++) begin
      pnf_hmem_wdata_t w;
      w = wb.beats[k];
      if (w.last != (k == wb.beats.size() - 1)) report_burst_rule("last flag");
      if (w.strb != 32'h0000_FFFF && w.strb != 32'hFFFF_0000 && w.strb != 32'hFFFF_FFFF) begin
        strobe_errors++;
      end
      if (k > 0 && !w.strb[0]) report_burst_rule("gap after the first beat");
      if (k < wb.beats.size() - 1 && !w.strb[31]) report_burst_rule("gap before the last beat");
      for (int half = 0; half < 2; half++) begin
        if (w.strb[16 * half]) begin
          longint unsigned position;
          position = (wb.addr + 64'(32 * k + 16 * half) - cq_base_now) >> 4;
          if (position != written_total % cq_size_now) begin
            report_burst_rule($sformatf("entry at %0d, expected %0d", position,
                                        written_total % cq_size_now));
          end
          if (written_total > released_total + cq_size_now - 2) report_burst_rule("past the free space");
          written_total++;
          entries++;
        end
      end
    end
    if (entries < 1 || entries > 8) report_burst_rule($sformatf("%0d entries", entries));
    else burst_sizes[entries]++;
  endfunction

  always @(posedge clk) begin
    hmem_ring_aw_ready <= ($urandom_range(0, 99) < ready_percent);
    hmem_ring_w_ready <= ($urandom_range(0, 99) < ready_percent);
    if (!rst_n) begin
      hmem_ring_b_valid <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_waiting.delete();
      in_flight = 0;
      written_total = 0;
      released_total = 0;
    end else begin
      if (ring_hmem_aw_valid && hmem_ring_aw_ready) begin
        aw_queue.push_back('{addr: ring_hmem_aw.addr, beats: int'(ring_hmem_aw.len) + 1,
                             id: int'(ring_hmem_aw.id)});
        in_flight++;
        aw_count++;
        if (in_flight > in_flight_max) in_flight_max = in_flight;
      end
      if (ring_hmem_w_valid && hmem_ring_w_ready) w_queue.push_back(ring_hmem_w);
      if (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        write_burst wb;
        aw_t aw;
        aw = aw_queue.pop_front();
        wb = new();
        wb.addr = aw.addr;
        wb.id = aw.id;
        wb.error = write_error || (bursts_seen == error_burst);
        if (bursts_seen == error_burst) entries_before_error = int'(written_total);
        wb.due = cycle + 64'((write_latency != 0) ? write_latency : $urandom_range(1, 40));
        for (int k = 0; k < aw.beats; k++) wb.beats.push_back(w_queue.pop_front());
        check_burst(wb);
        bursts_seen++;
        b_waiting.push_back(wb);
      end
      if (hmem_ring_b_valid && ring_hmem_b_ready) begin
        hmem_ring_b_valid <= 1'b0;
        in_flight--;
      end else if (!hmem_ring_b_valid) begin
        int due [$];
        due.delete();
        for (int k = 0; k < b_waiting.size(); k++) begin
          if (b_waiting[k].due <= cycle) due.push_back(k);
        end
        if (due.size() > 0) begin
          int pick;
          write_burst wb;
          pick = b_any_order ? due[$urandom_range(0, due.size() - 1)] : due[0];
          wb = b_waiting[pick];
          b_waiting.delete(pick);
          if (!wb.error) begin
            for (int k = 0; k < wb.beats.size(); k++) begin
              logic [255:0] word;
              logic [63:0] addr;
              addr = wb.addr + 64'(32 * k);
              word = mem_read(addr);
              for (int b = 0; b < 32; b++) begin
                if (wb.beats[k].strb[b]) word[8 * b +: 8] = wb.beats[k].data[8 * b +: 8];
              end
              mem[addr[63:5]] = word;
            end
          end
          hmem_ring_b_valid <= 1'b1;
          hmem_ring_b.resp <= wb.error ? 2'b10 : 2'b00;
          hmem_ring_b.id <= 5'(wb.id);
        end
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
      cqe_queue.push_back(random_cqe(ring_fe_desc.cid));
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

  // completion posting, payload held until taken, tags held until returned
  pnf_cqe_t    tag_expected [$];
  bit          tag_held [256];
  int          tags_returned = 0;
  int          tag_errors = 0;
  bit          auto_post = 1'b0;
  int          post_percent = 33;

  // the n-th entry since reset is in memory with its pass's phase
  function automatic bit entry_landed(int n, pnf_cqe_t exp);
    logic [63:0] addr;
    logic [255:0] word;
    pnf_cqe_t entry;
    addr = cq_base_now + 64'(16 * (n % cq_size_now));
    word = mem_read(addr);
    entry = addr[4] ? word[255:128] : word[127:0];
    return entry.phase == ((n / cq_size_now) % 2 == 0) && entry.tag == exp.tag && entry.cid == exp.cid &&
           entry.status == exp.status && entry.info == exp.info;
  endfunction

  function automatic pnf_cqe_t random_cqe(logic [15:0] cid);
    return '{rsvd3: '0, sq_head: '0, info: $urandom, fail_map: 16'($urandom),
             max_corrected: 8'($urandom), retry_steps: 8'($urandom), phase: 1'b0, rsvd0: '0,
             status: 4'($urandom), tag: 8'(0), cid: cid};
  endfunction

  function automatic logic [7:0] free_tag();
    int start;
    start = $urandom_range(0, 255);
    for (int k = 0; k < 256; k++) begin
      if (!tag_held[(start + k) % 256]) return 8'((start + k) % 256);
    end
    return 8'(start);
  endfunction

  function automatic bit tags_left();
    for (int k = 0; k < 256; k++) begin
      if (!tag_held[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_ring_cqe_valid <= 1'b0;
      cqe_queue.delete();
      tag_expected.delete();
      tags_returned = 0;
      foreach (tag_held[k]) tag_held[k] = 1'b0;
    end else begin
      if (int'(ring_cfg_cq_tail[14:0]) != tags_returned % cq_size_now) begin
        tag_errors++;
        if (tag_errors < 4) $display("  CQ_TAIL %0d after %0d returns", ring_cfg_cq_tail[14:0], tags_returned);
      end
      if (ring_fe_free_valid) begin
        pnf_cqe_t exp;
        exp = tag_expected.size() > 0 ? tag_expected.pop_front() : '0;
        if (ring_fe_free_tag != exp.tag || !tag_held[ring_fe_free_tag] ||
            !entry_landed(tags_returned, exp)) begin
          tag_errors++;
          if (tag_errors < 4) $display("  tag %0d returned, expected %0d", ring_fe_free_tag, exp.tag);
        end
        tag_held[ring_fe_free_tag] = 1'b0;
        tags_returned++;
      end
      if (fe_ring_cqe_valid && ring_fe_cqe_ready) begin
        cqe_accepted++;
        tag_expected.push_back(fe_ring_cqe);
        fe_ring_cqe_valid <= 1'b0;
      end else if (!fe_ring_cqe_valid && tags_left() && (auto_post || cqe_queue.size() > 0) &&
                   $urandom_range(0, 99) < post_percent) begin
        pnf_cqe_t next;
        next = (cqe_queue.size() > 0) ? cqe_queue.pop_front() : random_cqe(16'($urandom));
        next.tag = free_tag();
        tag_held[next.tag] = 1'b1;
        cqe_posted.push_back(next);
        fe_ring_cqe_valid <= 1'b1;
        fe_ring_cqe <= next;
      end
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
  int  consume_percent = 25;
  int  doorbell_percent = 8;

  always @(posedge clk) begin
    logic [63:0] addr;
    logic [255:0] word;
    pnf_cqe_t entry;
    cfg_cq_doorbell_valid <= 1'b0;
    if ((int'(ring_cfg_cq_tail[14:0]) + 1) % cq_size_now == cq_head) saw_full = 1'b1;
    if (consume && $urandom_range(0, 99) < consume_percent) begin
      addr = cq_base_now + 64'(cq_head * 16);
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
        cq_head = (cq_head + 1) % cq_size_now;
        if (cq_head == 0) cq_phase = !cq_phase;
        pending_doorbell++;
      end
    end
    if (pending_doorbell > 0 && (!consume || $urandom_range(0, 99) < doorbell_percent)) begin
      cfg_cq_doorbell_valid <= 1'b1;
      cfg_cq_doorbell_head <= 16'(cq_head);
      released_total += pending_doorbell;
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

  task automatic restart(logic [63:0] cq_base, int cq_size);
    rst_n <= 1'b0;
    @(posedge clk);
    auto_post = 1'b0;
    consume = 1'b1;
    produce = 1'b0;
    fe_take = 1'b0;
    write_error = 1'b0;
    write_latency = 0;
    b_any_order = 1'b0;
    ready_percent = 67;
    post_percent = 33;
    consume_percent = 25;
    doorbell_percent = 8;
    for (int k = 0; k < cq_size_now; k++) mem.delete(cq_base_now[63:5] + 59'((cq_base_now[4] + k) / 2));
    cq_base_now = cq_base;
    cq_size_now = cq_size;
    cfg_ring.cq_base = cq_base;
    cfg_ring.cq_size = 16'(cq_size);
    cqe_posted.delete();
    cqe_queue.delete();
    cq_head = 0;
    cq_phase = 1'b1;
    consumed = 0;
    pending_doorbell = 0;
    cqe_accepted = 0;
    saw_full = 1'b0;
    in_flight_max = 0;
    foreach (burst_sizes[k]) burst_sizes[k] = 0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    bit early;
    int head_before;
    int tail_before;
    int ar_before;
    int accepted_before;
    int returned_before;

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

    // write error on a completion stops posting and keeps the entry's tag
    write_error = 1'b1;
    accepted_before = cqe_accepted;
    returned_before = tags_returned;
    tail_before = int'(ring_cfg_cq_tail[14:0]);
    cqe_queue.push_back('{rsvd3: '0, sq_head: '0, info: 0, fail_map: 0, max_corrected: 0,
                          retry_steps: 0, phase: 1'b0, rsvd0: '0, status: 0, tag: 8'hEE,
                          cid: 16'hEEEE});
    repeat (300) @(posedge clk);
    check("cq_error_flag", ring_cfg_cq_tail[15] == 1'b1 && int'(ring_cfg_cq_tail[14:0]) == tail_before);
    check("cq_error_entry_held", cqe_posted.size() == 1 && cqe_accepted == accepted_before + 1 &&
          tags_returned == returned_before && tag_expected.size() == 1 && !ring_fe_cqe_ready);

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
    check("cq_tags_in_ring_order", tag_errors == 0, $sformatf("%0d errors", tag_errors));
    check("cq_burst_rules", burst_rule_errors == 0 && strobe_errors == 0,
          $sformatf("%0d bad bursts", burst_rule_errors));

    // bursts of every size against a ring end that is no multiple of eight and a 4 KiB page
    // boundary eleven entries in, responses in any order
    restart(64'h0000_0003_0000_0F50, 37);
    b_any_order = 1'b1;
    auto_post = 1'b1;
    post_percent = 60;
    consume_percent = 30;
    wait_for("sizes_completions", 200000, consumed, 2000);
    auto_post = 1'b0;
    repeat (500) @(posedge clk);
    check("sizes_contents", cqe_errors == 0 && cqe_posted.size() == 0,
          $sformatf("%0d errors, %0d left", cqe_errors, cqe_posted.size()));
    check("sizes_burst_rules", burst_rule_errors == 0 && strobe_errors == 0,
          $sformatf("%0d bad bursts", burst_rule_errors));
    begin
      bit every_size;
      every_size = 1'b1;
      for (int k = 1; k <= 8; k++) begin
        if (burst_sizes[k] == 0) every_size = 1'b0;
      end
      $display("  bursts of 1 to 8 entries: %0d %0d %0d %0d %0d %0d %0d %0d, %0d in flight at most",
               burst_sizes[1], burst_sizes[2], burst_sizes[3], burst_sizes[4], burst_sizes[5],
               burst_sizes[6], burst_sizes[7], burst_sizes[8], in_flight_max);
      check("sizes_one_to_eight", every_size,
            $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d", burst_sizes[1], burst_sizes[2],
                      burst_sizes[3], burst_sizes[4], burst_sizes[5], burst_sizes[6],
                      burst_sizes[7], burst_sizes[8]));
    end
    check("sizes_tags", tag_errors == 0 && tags_returned == cqe_accepted,
          $sformatf("%0d errors, %0d of %0d returned", tag_errors, tags_returned, cqe_accepted));
    check("sizes_ring_full", saw_full);

    // a lone entry is written at once when the ring is quiet
    restart(64'h0000_0003_0000_2000, 64);
    write_latency = 20;
    ready_percent = 100;
    repeat (20) @(posedge clk);
    begin
      int waited;
      cqe_queue.push_back(random_cqe(16'h1234));
      post_percent = 100;
      wait (fe_ring_cqe_valid && ring_fe_cqe_ready);
      @(posedge clk);
      waited = 0;
      while (!ring_hmem_aw_valid && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      check("lone_entry_prompt", waited <= 2, $sformatf("address after %0d clocks", waited));
      wait_for("lone_entry_consumed", 200, consumed, 1);
      check("lone_entry_tag", tags_returned == 1 && tag_errors == 0 && cqe_errors == 0);
    end

    // several bursts in flight at 300 clocks of write latency, and the rate
    restart(64'h0000_0004_0000_0FF0, 256);
    write_latency = 300;
    b_any_order = 1'b1;
    auto_post = 1'b1;
    post_percent = 100;
    consume_percent = 100;
    doorbell_percent = 100;
    repeat (2000) @(posedge clk);
    begin
      int start;
      int rate;
      start = tags_returned;
      repeat (20000) @(posedge clk);
      rate = (tags_returned - start) / 20;
      $display("  completions per 1,000 clocks at 300 clocks of write latency: %0d", rate);
      check("latency_rate", rate >= 80, $sformatf("%0d per 1,000 clocks", rate));
    end
    check("latency_in_flight", in_flight_max == 4, $sformatf("%0d bursts", in_flight_max));
    auto_post = 1'b0;
    repeat (2000) @(posedge clk);
    check("latency_contents", cqe_errors == 0 && cqe_posted.size() == 0 && tag_errors == 0 &&
          burst_rule_errors == 0 && tags_returned == cqe_accepted,
          $sformatf("%0d errors, %0d left", cqe_errors + tag_errors + burst_rule_errors,
                    cqe_posted.size()));

    // error response on one of several bursts in flight
    restart(64'h0000_0004_0000_0FF0, 256);
    write_latency = 300;
    b_any_order = 1'b1;
    auto_post = 1'b1;
    post_percent = 100;
    consume_percent = 100;
    doorbell_percent = 100;
    error_burst = bursts_seen + 6;
    repeat (3000) @(posedge clk);
    begin
      int aw_after;
      check("error_flag", ring_cfg_cq_tail[15] == 1'b1);
      check("error_tail", tags_returned == entries_before_error &&
            int'(ring_cfg_cq_tail[14:0]) == entries_before_error % 256 && tag_errors == 0,
            $sformatf("tail %0d, returned %0d, expected %0d", ring_cfg_cq_tail[14:0], tags_returned,
                      entries_before_error));
      $display("  error on burst %0d: tail %0d, %0d tags returned, %0d entries taken",
               error_burst, ring_cfg_cq_tail[14:0], tags_returned, cqe_accepted);
      aw_after = aw_count;
      repeat (1000) @(posedge clk);
      check("error_no_more_writes", aw_count == aw_after && !ring_fe_cqe_ready &&
            tags_returned == entries_before_error);
      check("error_bursts_in_flight", in_flight_max >= 3, $sformatf("%0d bursts", in_flight_max));
    end
    error_burst = -1;

    // reset clears the error, and the ring restarts from slot 0 with phase 1
    restart(CQ_BASE, CQ_SIZE);
    cqe_queue.push_back(random_cqe(16'h0042));
    wait_for("error_reset_consumed", 2000, consumed, 1);
    check("error_reset_clean", !ring_cfg_cq_tail[15] && cqe_errors == 0 && tag_errors == 0);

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

  localparam int unsigned NUM_CH = RING_NUM_CH;
  localparam int unsigned NUM_CE = RING_NUM_CE;
  localparam int unsigned SQ_ENTRY_BYTES = 64;
  localparam int unsigned CQ_ENTRY_BYTES = 16;

  // host memory map of the tests
  localparam longint unsigned SQ_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned CQ_BASE = 64'h0000_0001_0100_0000;
  localparam longint unsigned BUFFER_BASE = 64'h0000_0002_0000_0000;
  localparam longint unsigned BUFFER_STRIDE = 64'h1_0000;
  localparam longint unsigned SEGMENT_BASE = 64'h0000_0004_0000_0000;
  localparam longint unsigned SEGMENT_STRIDE = 64'h4_0000;
  localparam longint unsigned META_OFFSET = 64'h4000;
  localparam longint unsigned SG_LIST_OFFSET = 64'h8000;
  localparam host_word_t POISON_WORD = {8{32'hDEAD_BEEF}};

  static string test_name;
  static int unsigned failures;
  static int unsigned checks;
  static pnf_ref_model ref_model;

  // rings
  static int unsigned sq_entries;
  static int unsigned cq_entries;
  static int unsigned sq_tail;
  static int unsigned sq_head;
  static int unsigned cq_head;
  static bit cq_phase;
  static bit poller_enable;
  static bit poller_stop;
  static int unsigned cq_doorbell_batch;

  // scoreboard
  static int unsigned next_cid;
  static int unsigned outstanding;
  static int unsigned submitted;
  static int unsigned completed;
  static int unsigned status_count [16];
  static bit cid_live [int unsigned];
  static longint unsigned last_completion_cycle;
  static bit tag_seen [NUM_TAGS];

  // completion entries in ring order, kept while a test asks for them
  static bit cqe_record;
  static pnf_cqe_t cqe_log [$];

  // tag pool order, followed only by tests that start it right after a reset
  static bit tag_order_check;
  static bit [7:0] tag_free [$];
  static int unsigned tag_waiting [$];
  static bit [7:0] tag_expected [int unsigned];

  // cover points
  static int unsigned cover_hits [string];

  static function void hit(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  // per-test allowances
  static bit reset_chaos;
  static bit submit_busy;
  static int unsigned doorbell_holds;

  static function void fail(string what);
    failures++;
    $display("FAIL: [%0d] %s", tb_top.cycle, what);
  endfunction

  static function void note(string what);
    $display("[%0d] %s", tb_top.cycle, what);
  endfunction

  static function void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  static task clocks(int unsigned count);
    repeat (count) @(posedge tb_top.clk);
  endtask

  // reset

  static task hold_reset(int unsigned count = 20);
    tb_top.rst_n = 1'b0;
    clocks(count);
    tb_top.rst_n <= 1'b1;
  endtask

  static task fresh_state();
    ref_model = new(NUM_CH, NUM_CE);
    ref_model.id_bytes = 32'hB655_D7EC;
    sq_tail = 0;
    sq_head = 0;
    cq_head = 0;
    cq_phase = 1'b1;
    outstanding = 0;
    submit_busy = 1'b0;
    doorbell_holds = 0;
    cid_live.delete();
    tag_order_check = 1'b0;
    cqe_record = 1'b0;
    cqe_log.delete();
  endtask

  // register access

  // The pool hands out 0 to 255 after reset and then every returned tag in the
  // order the ring returned it, which is the order of the completion ring.
  static function void tag_order_start();
    tag_order_check = 1'b1;
    tag_free.delete();
    for (int t = 0; t < NUM_TAGS; t++) tag_free.push_back(8'(t));
    tag_waiting.delete();
    tag_expected.delete();
  endfunction

  static function void tag_order_resolve();
    while (tag_waiting.size() != 0 && tag_free.size() != 0) begin
      tag_expected[tag_waiting.pop_front()] = tag_free.pop_front();
    end
  endfunction

  static function void tag_order_completed(pnf_cqe_t cqe);
    if (!tag_expected.exists(cqe.cid)) begin
      fail($sformatf("cid %0d completed with tag %0d before any tag was free for it", cqe.cid, cqe.tag));
    end else begin
      if (cqe.tag != tag_expected[cqe.cid]) begin
        fail($sformatf("cid %0d carries tag %0d, expected %0d from the tag pool order", cqe.cid, cqe.tag,
                       tag_expected[cqe.cid]));
      end
      tag_expected.delete(cqe.cid);
    end
    tag_free.push_back(cqe.tag);
    tag_order_resolve();
  endfunction

  static task reg_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [1:0] want = 2'b00);
    logic [1:0] resp;
    tb_top.u_axil.write(addr, data, resp);
    if (resp != want) fail($sformatf("register write %05h = %08h responded %0d, expected %0d", addr, data, resp, want));
  endtask

  static task reg_read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, input logic [1:0] want = 2'b00);
    logic [1:0] resp;
    tb_top.u_axil.read(addr, data, resp);
    if (resp != want) fail($sformatf("register read %05h responded %0d, expected %0d", addr, resp, want));
  endtask

  static task reg_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] mask = '1,
                            string what = "");
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (value & mask),
          $sformatf("register %s (%05h) reads %08h, expected %08h under mask %08h", what, addr, data, value, mask));
  endtask

  static task wait_init(int unsigned limit = 200_000);
    logic [31:0] status;
    int unsigned waited = 0;
    do begin
      reg_read(REG_GLOBAL_STATUS, status);
      clocks(50);
      waited += 60;
    end while (!(status[GLOBAL_STATUS_CFG_INIT] && status[GLOBAL_STATUS_CH_INIT]) && waited < limit);
    check(status[GLOBAL_STATUS_CFG_INIT] && status[GLOBAL_STATUS_CH_INIT],
          $sformatf("initialization finished (GLOBAL_STATUS %08h)", status));
  endtask

  // rings

  static task ring_setup(int unsigned sq_size = 256, int unsigned cq_size = 256);
    sq_entries = sq_size;
    cq_entries = cq_size;
    sq_tail = 0;
    sq_head = 0;
    cq_head = 0;
    cq_phase = 1'b1;
    for (longint unsigned a = CQ_BASE; a < CQ_BASE + cq_size * CQ_ENTRY_BYTES; a += HOST_WORD_BYTES) begin
      host_mem.write_word(a, '0, '1);
    end
    reg_write(REG_SQ_BASE_LO, SQ_BASE[31:0]);
    reg_write(REG_SQ_BASE_HI, SQ_BASE[63:32]);
    reg_write(REG_SQ_SIZE, sq_size);
    reg_write(REG_CQ_BASE_LO, CQ_BASE[31:0]);
    reg_write(REG_CQ_BASE_HI, CQ_BASE[63:32]);
    reg_write(REG_CQ_SIZE, cq_size);
  endtask

  static task bring_up();
    fresh_state();
    wait_init();
    ring_setup();
    start_poller();
  endtask

  static function int unsigned sq_free();
    return sq_entries - 1 - ((sq_tail + sq_entries - sq_head) % sq_entries);
  endfunction

  static function void write_descriptor(longint unsigned addr, pnf_desc_t desc);
    bit [511:0] raw = desc;
    for (int d = 0; d < 16; d++) host_mem.write_dword(addr + 4 * d, raw[32*d+:32]);
  endfunction

  // page data placement

  static function longint unsigned buffer_of(int unsigned cid);
    return BUFFER_BASE + longint'(cid) * BUFFER_STRIDE;
  endfunction

  static function void make_segments(int unsigned cid, int unsigned count, ref pnf_segment_t segments[$]);
    int unsigned remaining_words = PAGE_DATA_BYTES / HOST_WORD_BYTES;
    longint unsigned addr = SEGMENT_BASE + longint'(cid) * SEGMENT_STRIDE + 32 * $urandom_range(127);
    segments.delete();
    for (int unsigned i = 0; i < count; i++) begin
      pnf_segment_t segment;
      int unsigned words;
      int unsigned left = count - i - 1;
      if (left == 0) words = remaining_words;
      else words = $urandom_range(remaining_words - left, 1);
      if (words > remaining_words - left) words = remaining_words - left;
      segment.addr = addr;
      segment.length = words * HOST_WORD_BYTES;
      segments.push_back(segment);
      remaining_words -= words;
      addr += segment.length + 32 * $urandom_range(200);
    end
  endfunction

  static function void write_sg_list(longint unsigned list_addr, const ref pnf_segment_t segments[$]);
    foreach (segments[i]) begin
      host_mem.write_qword(list_addr + SG_ENTRY_BYTES * i, segments[i].addr);
      host_mem.write_dword(list_addr + SG_ENTRY_BYTES * i + 8, segments[i].length);
      host_mem.write_dword(list_addr + SG_ENTRY_BYTES * i + 12, 0);
    end
  endfunction

  // page bytes in the host order of the segments, a word at a time
  static function void place_page(const ref pnf_segment_t segments[$], input pnf_ref_page page);
    int unsigned offset = 0;
    foreach (segments[i]) begin
      for (int unsigned w = 0; w < segments[i].length / HOST_WORD_BYTES; w++) begin
        host_word_t word;
        for (int b = 0; b < HOST_WORD_BYTES; b++) word[8*b+:8] = page.data[offset + b];
        host_mem.write_word(segments[i].addr + w * HOST_WORD_BYTES, word, '1);
        offset += HOST_WORD_BYTES;
      end
    end
  endfunction

  static function void poison(const ref pnf_segment_t segments[$], input longint unsigned meta_addr);
    foreach (segments[i]) begin
      for (int unsigned w = 0; w < segments[i].length / HOST_WORD_BYTES; w++) begin
        host_mem.write_word(segments[i].addr + w * HOST_WORD_BYTES, POISON_WORD, '1);
      end
    end
    host_mem.write_word(meta_addr, POISON_WORD, '1);
  endfunction

  // descriptors

  static function pnf_desc_t make_desc(pnf_opcode_e opcode, int unsigned ch, int unsigned ce, int unsigned lun,
                                          int unsigned block = 0, int unsigned page = 0, int unsigned t_level = 9,
                                          bit scramble = 1'b0);
    pnf_desc_t desc = '0;
    desc.opcode = opcode;
    desc.flags[FLAG_SCRAMBLE] = scramble;
    desc.t_level = t_level;
    desc.ch = ch;
    desc.ce = ce;
    desc.lun = lun;
    desc.block = block;
    desc.page = page;
    return desc;
  endfunction

  static function int unsigned take_cid();
    int unsigned cid;
    do begin
      cid = next_cid;
      next_cid = (next_cid + 1) % 65536;
    end while (cid_live.exists(cid));
    return cid;
  endfunction

  // submit one command; sg_count 0 means a direct buffer
  static task submit(pnf_desc_t desc, output pnf_expect expect_entry, input pnf_ref_page page = null,
                        input int unsigned sg_count = 0, input bit ring_doorbell = 1'b1);
    pnf_segment_t segments[$];
    longint unsigned buffer;
    int unsigned waited = 0;
    while (submit_busy) clocks(1);
    submit_busy = 1'b1;
    while (sq_free() == 0 || outstanding >= 1024) begin
      clocks(16);
      if (++waited == 100_000) begin
        fail("submission ring stayed full");
        give_up();
      end
    end
    desc.cid = take_cid();
    buffer = buffer_of(desc.cid);
    // a descriptor that fails intake never touches host memory, and its pointers may name the buffer of
    // a command still queued, so nothing is written for it
    if ((desc.opcode == OPC_READ || desc.opcode == OPC_PROGRAM) && !ref_model.intake_invalid(desc)) begin
      if (desc.meta_ptr == 0) desc.meta_ptr = buffer + META_OFFSET;
      if (desc.flags[FLAG_SG] && sg_count == 0) begin
        // the test wrote its own list
        for (int i = 0; i < desc.sg_count && i < SG_MAX_ENTRIES; i++) begin
          pnf_segment_t segment;
          segment.addr = host_mem.read_qword(desc.data_ptr + SG_ENTRY_BYTES * i);
          segment.length = host_mem.read_dword(desc.data_ptr + SG_ENTRY_BYTES * i + 8);
          segments.push_back(segment);
        end
      end else if (sg_count != 0) begin
        make_segments(desc.cid, sg_count, segments);
        desc.flags[FLAG_SG] = 1'b1;
        desc.sg_count = sg_count;
        desc.data_ptr = buffer + SG_LIST_OFFSET;
        write_sg_list(desc.data_ptr, segments);
      end else begin
        pnf_segment_t whole;
        whole.addr = buffer;
        whole.length = PAGE_DATA_BYTES;
        if (desc.data_ptr == 0) desc.data_ptr = buffer;
        else whole.addr = desc.data_ptr;
        segments.push_back(whole);
      end
      if (desc.opcode == OPC_PROGRAM) begin
        if (page == null) begin
          page = new();
          page.randomize_contents();
        end
        place_page(segments, page);
        for (int b = 0; b < META_BEAT_BYTES; b += 4) begin
          host_mem.write_dword(desc.meta_ptr + b, {page.meta[b+3], page.meta[b+2], page.meta[b+1], page.meta[b]});
        end
      end else begin
        poison(segments, desc.meta_ptr);
      end
    end
    expect_entry = ref_model.submit(desc, page, segments);
    hit($sformatf("opcode_%02h", desc.opcode));
    if (desc.opcode == OPC_READ || desc.opcode == OPC_PROGRAM) begin
      hit($sformatf("%s_t%0d", desc.opcode == OPC_READ ? "read" : "program", desc.t_level));
      hit(desc.flags[FLAG_SCRAMBLE] ? "scramble_on" : "scramble_off");
      hit(!desc.flags[FLAG_SG] ? "buffer_direct" : desc.sg_count == 1 ? "sg_single" :
          desc.sg_count == SG_MAX_ENTRIES ? "sg_full" : "sg_list");
    end
    if (sq_tail == sq_entries - 1) hit("sq_wrap");
    write_descriptor(SQ_BASE + sq_tail * SQ_ENTRY_BYTES, desc);
    sq_tail = (sq_tail + 1) % sq_entries;
    if (tag_order_check) begin
      tag_waiting.push_back(desc.cid);
      tag_order_resolve();
    end
    cid_live[desc.cid] = 1'b1;
    outstanding++;
    submitted++;
    if (ring_doorbell && doorbell_holds == 0) reg_write(REG_SQ_TAIL, sq_tail);
    submit_busy = 1'b0;
  endtask

  static task doorbell();
    while (submit_busy) clocks(1);
    submit_busy = 1'b1;
    reg_write(REG_SQ_TAIL, sq_tail);
    submit_busy = 1'b0;
  endtask

  // completions

  static function bit compare_read(pnf_expect expect_entry, pnf_cqe_t cqe, pnf_ref_page page);
    int unsigned offset = 0;
    int unsigned bad_bytes = 0;
    int first_bad = -1;
    pnf_fault miscorrected = ref_model.decided_fault(expect_entry.desc);
    foreach (expect_entry.segments[i]) begin
      pnf_segment_t segment = expect_entry.segments[i];
      for (int unsigned w = 0; w < segment.length / HOST_WORD_BYTES; w++) begin
        host_word_t word = host_mem.read_word(segment.addr + w * HOST_WORD_BYTES);
        int unsigned slot = offset / SLOT_DATA_BYTES;
        bit failed_slot = cqe.fail_map[slot];
        for (int b = 0; b < HOST_WORD_BYTES; b++) begin
          byte unsigned want = failed_slot ? POISON_WORD[8*b+:8] : page.data[offset + b];
          if (miscorrected != null && !failed_slot && miscorrected.decided_xor.exists(offset + b)) begin
            want ^= miscorrected.decided_xor[offset + b];
          end
          if (word[8*b+:8] != want) begin
            bad_bytes++;
            if (first_bad < 0) first_bad = offset + b;
          end
        end
        offset += HOST_WORD_BYTES;
      end
    end
    for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
      if (cqe.fail_map[k]) continue;
      for (int b = 0; b < 2; b++) begin
        byte unsigned got = host_mem.read_byte(expect_entry.meta_addr + 2 * k + b);
        byte unsigned want = page.meta[2 * k + b];
        if (miscorrected != null && miscorrected.decided_xor.exists(PAGE_DATA_BYTES + 2 * k + b)) begin
          want ^= miscorrected.decided_xor[PAGE_DATA_BYTES + 2 * k + b];
        end
        if (got != want) begin
          bad_bytes++;
          if (first_bad < 0) first_bad = PAGE_DATA_BYTES + 2 * k + b;
        end
      end
    end
    if (bad_bytes != 0) begin
      fail($sformatf("read cid %0d (ch %0d ce %0d lun %0d block %0d page %0d): %0d bytes differ, first at page byte %0d",
                     cqe.cid, expect_entry.desc.ch, expect_entry.desc.ce, expect_entry.desc.lun,
                     expect_entry.desc.block, expect_entry.desc.page, bad_bytes, first_bad));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  static function void process_cqe(pnf_cqe_t cqe);
    pnf_expect expect_entry;
    string where;
    checks++;
    if (!ref_model.by_cid.exists(cqe.cid) || !cid_live.exists(cqe.cid)) begin
      fail($sformatf("completion for cid %0d (tag %0d, status %s) that is not outstanding",
                     cqe.cid, cqe.tag, status_name(cqe.status)));
      return;
    end
    expect_entry = ref_model.by_cid[cqe.cid];
    cid_live.delete(cqe.cid);
    if (tag_order_check) tag_order_completed(cqe);
    expect_entry.completed = 1'b1;
    expect_entry.got_status = cqe.status;
    expect_entry.got_tag = cqe.tag;
    expect_entry.completed_cycle = tb_top.cycle;
    outstanding--;
    completed++;
    expect_entry.completion_rank = completed;
    status_count[cqe.status]++;
    tag_seen[cqe.tag] = 1'b1;
    last_completion_cycle = tb_top.cycle;
    where = $sformatf("cid %0d opcode %0d ch %0d ce %0d lun %0d block %0d page %0d", cqe.cid,
                      expect_entry.desc.opcode, expect_entry.desc.ch, expect_entry.desc.ce, expect_entry.desc.lun,
                      expect_entry.desc.block, expect_entry.desc.page);

    if (cqe.rsvd0 != 0 || cqe.rsvd3 != 0) fail($sformatf("%s: completion reserved bits are not zero", where));

    // reads are judged against the page they see
    if (expect_entry.desc.opcode == OPC_READ && expect_entry.allows(ST_SUCCESS)) begin
      pnf_version_e state;
      pnf_ref_page page = ref_model.expected_read(expect_entry, state);
      if (page == null) begin
        expect_entry.allow(ST_UNCORRECTABLE);
        if (!expect_entry.allows(cqe.status)) begin
          fail($sformatf("%s: status %s, expected %s", where, status_name(cqe.status), expect_entry.allowed_text()));
        end
      end else begin
        if (expect_entry.resolve_at_completion) ref_model.read_outcome(expect_entry);
        if (!expect_entry.allows(cqe.status)) begin
          fail($sformatf("%s: status %s, expected %s", where, status_name(cqe.status), expect_entry.allowed_text()));
        end
      end
      if (page != null && expect_entry.allows(cqe.status) && (cqe.status == ST_SUCCESS || cqe.status == ST_UNCORRECTABLE)) begin
        void'(compare_read(expect_entry, cqe, page));
        if (expect_entry.retry_steps >= 0 && cqe.retry_steps != expect_entry.retry_steps) begin
          fail($sformatf("%s: retry_steps %0d, expected %0d", where, cqe.retry_steps, expect_entry.retry_steps));
        end
        if (expect_entry.max_corrected >= 0 && cqe.max_corrected != expect_entry.max_corrected) begin
          fail($sformatf("%s: max_corrected %0d, expected %0d", where, cqe.max_corrected, expect_entry.max_corrected));
        end
        if (expect_entry.fail_map >= 0 &&
            (cqe.fail_map & ~expect_entry.fail_map_free) != (expect_entry.fail_map[15:0] & ~expect_entry.fail_map_free)) begin
          fail($sformatf("%s: fail_map %04h, expected %04h", where, cqe.fail_map, expect_entry.fail_map[15:0]));
        end
      end
      if (cqe.status == ST_SUCCESS && cqe.fail_map != 0) fail($sformatf("%s: SUCCESS with fail_map %04h", where, cqe.fail_map));
      if (cqe.status == ST_UNCORRECTABLE && cqe.fail_map == 0) fail($sformatf("%s: UNCORRECTABLE with an empty fail_map", where));
      if (ref_model.ldpc) check_read_info(expect_entry, cqe, where);
      ref_model.count_error(expect_entry.desc, cqe.status);
      return;
    end

    if (!expect_entry.allows(cqe.status)) begin
      fail($sformatf("%s: status %s, expected %s", where, status_name(cqe.status), expect_entry.allowed_text()));
    end else if (cqe.status == ST_SUCCESS && (cqe.info & expect_entry.info_mask) != (expect_entry.info & expect_entry.info_mask)) begin
      fail($sformatf("%s: info %08h, expected %08h under mask %08h", where, cqe.info, expect_entry.info, expect_entry.info_mask));
    end
    if (expect_entry.desc.opcode != OPC_READ && (cqe.retry_steps != 0 || cqe.fail_map != 0)) begin
      fail($sformatf("%s: retry_steps %0d fail_map %04h on a command that is not a read", where, cqe.retry_steps, cqe.fail_map));
    end
    ref_model.resolve(expect_entry, cqe.status);
    ref_model.count_error(expect_entry.desc, cqe.status);
  endfunction

  static function pnf_cqe_t read_cqe(int unsigned index);
    bit [127:0] raw;
    for (int d = 0; d < 4; d++) raw[32*d+:32] = host_mem.read_dword(CQ_BASE + index * CQ_ENTRY_BYTES + 4 * d);
    return pnf_cqe_t'(raw);
  endfunction

  static task poll_completions();
    int unsigned consumed = 0;
    forever begin
      pnf_cqe_t cqe = read_cqe(cq_head);
      if (cqe.phase != cq_phase) break;
      if (int'(cqe.sq_head) >= sq_entries) fail($sformatf("completion sq_head %0d outside the ring", cqe.sq_head));
      else sq_head = cqe.sq_head;
      if (cqe_record) cqe_log.push_back(cqe);
      process_cqe(cqe);
      cq_head++;
      if (cq_head == cq_entries) begin
        hit("cq_wrap");
        cq_head = 0;
        cq_phase = !cq_phase;
      end
      consumed++;
    end
    if (consumed != 0) reg_write(REG_CQ_HEAD, cq_head);
  endtask

  static task start_poller();
    poller_stop = 1'b0;
    if (poller_enable) return;
    poller_enable = 1'b1;
    fork
      begin
        while (!poller_stop) begin
          clocks(16);
          if (tb_top.rst_n && !poller_stop) poll_completions();
        end
        poller_enable = 1'b0;
      end
    join_none
  endtask

  static task stop_poller();
    poller_stop = 1'b1;
    while (poller_enable) clocks(1);
  endtask

  static task wait_quiet(int unsigned limit = 1_000_000, string what = "outstanding commands");
    longint unsigned start = tb_top.cycle;
    while (outstanding != 0 && tb_top.cycle - start < limit) clocks(64);
    if (outstanding != 0) begin
      fail($sformatf("%0d %s never completed within %0d clocks", outstanding, what, limit));
      give_up();
    end
  endtask

  // a command that never completes leaves nothing useful to check, so the test ends here
  static task give_up();
    int unsigned listed = 0;
    foreach (cid_live[cid]) begin
      pnf_expect e = ref_model.by_cid[cid];
      if (listed++ < 20) begin
        note($sformatf("  missing cid %0d opcode %0d ch %0d ce %0d lun %0d block %0d page %0d", cid, e.desc.opcode,
                       e.desc.ch, e.desc.ce, e.desc.lun, e.desc.block, e.desc.page));
      end
    end
    finish_test();
  endtask

  // submit one command and wait for it
  static task run_one(pnf_desc_t desc, output pnf_expect expect_entry, input pnf_ref_page page = null,
                         input int unsigned sg_count = 0, input int unsigned limit = 500_000);
    submit(desc, expect_entry, page, sg_count);
    wait_quiet(limit);
  endtask

  // invariants from the models

  // what the block did, printed when a test ends
  static function void activity_summary();
    note($sformatf("host memory: %0d read bursts, %0d write bursts, %0d error responses", host_mem.read_bursts,
                   host_mem.write_bursts, host_mem.error_bursts));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      longint unsigned done [NUM_KINDS];
      foreach (done[k]) done[k] = 0;
      for (int ce = 0; ce < NUM_CE; ce++) begin
        for (int lun = 0; lun < 2; lun++) begin
          foreach (done[k]) done[k] += tb_top.targets[ch][ce].lun[lun].ops_done[k];
        end
      end
      note($sformatf("channel %0d: %0d data beats, nand ops done: %0d reset, %0d read, %0d program, %0d erase, %0d feature",
                     ch, tb_top.data_beats[ch], done[KIND_RESET], done[KIND_READ], done[KIND_PROGRAM], done[KIND_ERASE],
                     done[KIND_FEATURE]));
    end
  endfunction

  static function void model_checks();
    int unsigned total = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check(tb_top.busy_errors[ch] == 0, $sformatf("channel %0d: %0d commands reached a busy LUN", ch, tb_top.busy_errors[ch]));
      check(tb_top.epoch_errors[ch] == 0, $sformatf("channel %0d: %0d bus cycles mixed epochs", ch, tb_top.epoch_errors[ch]));
      total += tb_top.model_errors[ch];
    end
    check(total == 0, $sformatf("PHY and NAND models reported %0d errors", total));
    check(host_mem.protocol_errors == 0, $sformatf("AXI memory saw %0d protocol errors", host_mem.protocol_errors));
    check(tb_top.u_axil.errors == 0, $sformatf("AXI-Lite master saw %0d hung transfers", tb_top.u_axil.errors));
  endfunction

  static function void gap_summary();
    longint unsigned ready_gaps = 0;
    longint unsigned busy_gaps = 0;
    longint ready_closest = longint'(1) << 40;
    longint busy_closest = longint'(1) << 40;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ready_gaps += tb_top.rr_checks[ch];
      busy_gaps += tb_top.wb_checks[ch];
      if (tb_top.rr_closest[ch] < ready_closest) ready_closest = tb_top.rr_closest[ch];
      if (tb_top.wb_closest[ch] < busy_closest) busy_closest = tb_top.wb_closest[ch];
    end
    note($sformatf("PHY models checked %0d t_rr gaps and %0d t_wb gaps", ready_gaps, busy_gaps));
    if (ready_gaps != 0) note($sformatf("closest t_rr gap: %0d clocks over the profile", ready_closest));
    if (busy_gaps != 0) note($sformatf("closest t_wb gap: %0d clocks over the profile", busy_closest));
  endfunction

  static task finish_test();
    stop_poller();
    clocks(2);
    model_checks();
    if (outstanding != 0) fail($sformatf("%0d commands still outstanding at the end", outstanding));
    activity_summary();
    gap_summary();
    note($sformatf("submitted %0d completed %0d checks %0d", submitted, completed, checks));
    for (int st = 0; st < 16; st++) if (status_count[st] != 0) cover_hits[$sformatf("status_%s", status_name(st))] = status_count[st];
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    ldpc_summary();
    if (failures == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL (%0d failures)", test_name, failures);
    $finish;
  endtask

  static task wait_done(pnf_expect expect_entry, int unsigned limit = 200_000);
    longint unsigned start = tb_top.cycle;
    while (!expect_entry.completed && tb_top.cycle - start < limit) clocks(32);
    if (!expect_entry.completed) begin
      fail($sformatf("cid %0d (opcode %0d ch %0d ce %0d lun %0d) did not complete within %0d clocks",
                     expect_entry.desc.cid, expect_entry.desc.opcode, expect_entry.desc.ch, expect_entry.desc.ce,
                     expect_entry.desc.lun, limit));
      give_up();
    end
  endtask

  // scrambler keystream of the sequence table section
  static function bit [31:0] keystream_advance(bit [31:0] state);
    for (int i = 0; i < 32; i++) state = (state >> 1) ^ (state[0] ? 32'hE000_0200 : 32'h0);
    return state;
  endfunction

  static function bit [31:0] slot_seed(bit [23:0] row, int unsigned slot);
    return {row ^ 24'h9E_3779, 4'(slot), 4'b0001};
  endfunction

  static function bit [23:0] row_of(int unsigned lun, int unsigned block, int unsigned page);
    return 24'((lun << 20) | ((block & 12'hFFF) << 8) | (page & 8'hFF));
  endfunction

  static function int unsigned parity_bytes(int unsigned t_level);
    return (t_level == 9 || is_ldpc(t_level)) ? 126 : 14 * t_level;
  endfunction

  // compare the page in the nand array with the host data it was programmed from
  static function void check_raw_page(pnf_desc_t desc, pnf_ref_page page);
    page_t raw;
    bit [23:0] row = row_of(desc.lun, desc.block, desc.page);
    int unsigned bad = 0;
    int first_bad = -1;
    raw = tb_top.targets[desc.ch][desc.ce].read_page(desc.lun, row);
    for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
      bit [31:0] state = slot_seed(row, k);
      int unsigned pad_start = SLOT_DATA_BYTES + SLOT_META_BYTES + parity_bytes(desc.t_level);
      for (int j = 0; j < SLOT_BYTES / 4; j++) begin
        bit [31:0] word = raw[k * (SLOT_BYTES / 4) + j];
        state = keystream_advance(state);
        if (desc.flags[FLAG_SCRAMBLE]) word ^= state;
        for (int lane = 0; lane < 4; lane++) begin
          int unsigned b = 4 * j + lane;
          byte unsigned got = word[8*lane+:8];
          byte unsigned want;
          byte unsigned mask = 8'hFF;
          if (b < SLOT_DATA_BYTES) want = page.data[k * SLOT_DATA_BYTES + b];
          else if (b < SLOT_DATA_BYTES + SLOT_META_BYTES) want = page.meta[2 * k + b - SLOT_DATA_BYTES];
          else if (b >= pad_start) want = 8'hFF;
          else if (desc.t_level == 9 && b == SLOT_BYTES - 1) begin
            want = 8'h7F;
            mask = 8'h7F;
          end else continue;
          if ((got & mask) != (want & mask)) begin
            bad++;
            if (first_bad < 0) first_bad = k * SLOT_BYTES + b;
          end
        end
      end
    end
    check(bad == 0, $sformatf("array page ch %0d ce %0d lun %0d block %0d page %0d t_level %0d scramble %0d: %0d bytes differ from the programmed data, first at array byte %0d",
                              desc.ch, desc.ce, desc.lun, desc.block, desc.page, desc.t_level, desc.flags[FLAG_SCRAMBLE], bad, first_bad));
  endfunction

  // nand model setup shared by the tests
  static function void set_nand_times(longint unsigned t_r, longint unsigned t_prog, longint unsigned t_bers);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tb_top.phy_times[ch].t_r = t_r;
      tb_top.phy_times[ch].t_prog = t_prog;
      tb_top.phy_times[ch].t_bers = t_bers;
    end
  endfunction

  // bit errors of one page in the nand model and in the reference model
  static function void inject_errors(pnf_desc_t desc, int unsigned counts[SLOTS_PER_PAGE]);
    pnf_nand_error_spec spec = new(0);
    pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    foreach (counts[k]) begin
      spec.base[k] = counts[k];
      fault.bit_errors[k] = counts[k];
    end
    spec.floor_errors = 4096;
    fault.has_errors = 1'b1;
    tb_top.targets[desc.ch][desc.ce].set_errors(desc.lun, row_of(desc.lun, desc.block, desc.page), spec);
  endfunction

  static task wait_tags_free(int unsigned limit = 20_000);
    logic [31:0] status;
    longint unsigned start = tb_top.cycle;
    do begin
      reg_read(REG_GLOBAL_STATUS, status);
      if (status[24:16] == NUM_TAGS) break;
      clocks(64);
    end while (tb_top.cycle - start < limit);
    check(status[24:16] == NUM_TAGS, $sformatf("GLOBAL_STATUS.TAGS_FREE is %0d after every completion, expected %0d",
                                               status[24:16], NUM_TAGS));
  endtask

  // ring pointers agree with the host once everything has completed
  static task check_ring_idle();
    reg_expect(REG_SQ_HEAD, sq_tail, 32'h7FFF, "SQ_HEAD");
    reg_expect(REG_CQ_TAIL, cq_head, 32'h7FFF, "CQ_TAIL");
    wait_tags_free();
  endtask

  // per-lun error counts against the completions seen
  static task check_error_counts();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < NUM_CE; ce++) begin
        for (int lun = 0; lun < 2; lun++) begin
          int unsigned g = 16 * ch + 2 * ce + lun;
          reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), ref_model.error_count[g], 32'h0000_FFFF,
                     $sformatf("LUN_STATUS.ERR_COUNT of ch %0d ce %0d lun %0d", ch, ce, lun));
        end
      end
    end
  endtask

  // ldpc

  // program a page and check its array image, with the parity left to the test script
  static task ldpc_program(pnf_desc_t desc, output pnf_expect e, input pnf_ref_page page = null,
                              input int unsigned sg_count = 0);
    if (page == null) begin
      page = new();
      page.randomize_contents();
    end
    desc.opcode = OPC_PROGRAM;
    submit(desc, e, page, sg_count);
    wait_done(e, 400_000);
    if (e.got_status == ST_SUCCESS) begin
      check_raw_page(desc, page);
      if (is_ldpc(desc.t_level)) ldpc_record_program(desc);
    end
  endtask

  // the completion entry of a command, kept while cqe_record is set
  static function pnf_cqe_t completion_of(int unsigned cid);
    for (int i = cqe_log.size() - 1; i >= 0; i--) if (cqe_log[i].cid == cid) return cqe_log[i];
    fail($sformatf("no completion entry recorded for cid %0d", cid));
    return '0;
  endfunction

module pnf_stream_test;

  import pnf_pkg::*;
  import pnf_ref_pkg::*;
  import pnf_nand_model_pkg::*;
  import pnf_top_regs_pkg::*;

  // The tests are static methods of a class for the reason given in the ring build's test program.
  class pnf_stream_suite;

  localparam int unsigned NUM_CH = STREAM_NUM_CH;
  localparam int unsigned NUM_CE = STREAM_NUM_CE;
  localparam int unsigned HOST_PAGE_BEATS = PAGE_DATA_BYTES / WORD_BYTES;
  localparam int unsigned SLOT_BEATS = SLOT_DATA_BYTES / WORD_BYTES;

  static string test_name;
  static int unsigned failures;
  static int unsigned checks;
  static pnf_ref_model ref_model;

  // back-pressure, in percent of clocks
  static int unsigned cmd_gap_pct;
  static int unsigned wdata_gap_pct;
  static int unsigned rdata_stall_pct;
  static int unsigned cmpl_stall_pct;

  // host copy of the tag sequence
  static int unsigned tag_pool[$];
  static int unsigned awaiting_tag[$];
  static int unsigned tag_of_cid[int unsigned];
  static int unsigned cid_of_tag[int unsigned];

  // commands
  static int unsigned next_cid;
  static int unsigned outstanding;
  static int unsigned submitted;
  static int unsigned completed;
  static int unsigned status_count[16];
  static bit cid_live[int unsigned];
  static pnf_desc_t cmd_queue[$];
  static pnf_ref_page program_page[int unsigned];
  static longint unsigned completion_cycle[int unsigned];

  // data requests and pages
  static int unsigned request_queue[$];
  static int unsigned request_order[$];
  static bit requested[int unsigned];
  static longint unsigned page_sent_cycle[int unsigned];
  static bit wdata_early;
  static int unsigned early_cid;

  // while wdata_hold is set the host offers no beat of the page of wdata_hold_cid from wdata_hold_beat on
  static bit wdata_hold;
  static int unsigned wdata_hold_cid;
  static int unsigned wdata_hold_beat;
  static int unsigned wdata_cid;
  static int unsigned wdata_beat;
  static longint unsigned wdata_offered_at;
  static longint unsigned wdata_longest_wait;

  // read data as it arrives, by tag
  class pnf_read_capture;
    bit [WORD_BITS-1:0] words[SLOTS_PER_PAGE][SLOT_BEATS];
    bit [SLOTS_PER_PAGE-1:0] slot_seen;
    int last_slot;
    bit meta_seen;
    bit [WORD_BITS-1:0] meta;
    longint unsigned last_cycle;

    function new();
      slot_seen = '0;
      last_slot = -1;
      meta_seen = 1'b0;
      last_cycle = 0;
    endfunction
  endclass

  static pnf_read_capture capture[int unsigned];

  // clock of the last read data beat of each completed read, by cid
  static longint unsigned read_end_cycle[int unsigned];

  // completions waiting one clock for their data to be judged
  typedef struct {
    pnf_cqe_t cqe;
    longint unsigned cycle;
  } pnf_pending_cqe_t;

  static pnf_pending_cqe_t judge_queue[$];

  // completion entries in the order judged, kept while a test asks for them
  static bit cqe_record;
  static pnf_cqe_t cqe_log[$];

  // stream checks
  static int unsigned reset_violations;
  static int unsigned hold_violations;
  static bit host_stop;

  static function void fail(string what);
    failures++;
    $display("FAIL: [%0d] %s", tb_stream_top.cycle, what);
  endfunction

  static function void note(string what);
    $display("[%0d] %s", tb_stream_top.cycle, what);
  endfunction

  static function void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  static task clocks(int unsigned count);
    repeat (count) @(posedge tb_stream_top.clk);
  endtask

  // register access

  static task reg_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [1:0] want = 2'b00);
    logic [1:0] resp;
    tb_stream_top.u_axil.write(addr, data, resp);
    if (resp != want) fail($sformatf("register write %05h = %08h responded %0d, expected %0d", addr, data, resp, want));
  endtask

  static task reg_read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    tb_stream_top.u_axil.read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("register read %05h responded %0d", addr, resp));
  endtask

  static task wait_init(int unsigned limit = 200_000);
    logic [31:0] status;
    longint unsigned start = tb_stream_top.cycle;
    do begin
      reg_read(REG_GLOBAL_STATUS, status);
      clocks(50);
    end while (!(status[GLOBAL_STATUS_CFG_INIT] && status[GLOBAL_STATUS_CH_INIT]) && tb_stream_top.cycle - start < limit);
    check(status[GLOBAL_STATUS_CFG_INIT] && status[GLOBAL_STATUS_CH_INIT],
          $sformatf("initialization finished (GLOBAL_STATUS %08h)", status));
  endtask

  // host state

  static task host_reset_state();
    ref_model = new(NUM_CH, NUM_CE);
    ref_model.id_bytes = 32'hB655_D7EC;
    tag_pool.delete();
    for (int unsigned t = 0; t < NUM_TAGS; t++) tag_pool.push_back(t);
    awaiting_tag.delete();
    tag_of_cid.delete();
    cid_of_tag.delete();
    outstanding = 0;
    cid_live.delete();
    cmd_queue.delete();
    program_page.delete();
    completion_cycle.delete();
    request_queue.delete();
    request_order.delete();
    requested.delete();
    page_sent_cycle.delete();
    capture.delete();
    judge_queue.delete();
    cqe_record = 1'b0;
    cqe_log.delete();
  endtask

  static task hold_reset(int unsigned count = 20);
    tb_stream_top.rst_n = 1'b0;
    clocks(count);
    host_reset_state();
    tb_stream_top.rst_n <= 1'b1;
  endtask

  static function void assign_tags();
    while (awaiting_tag.size() != 0 && tag_pool.size() != 0) begin
      int unsigned cid = awaiting_tag.pop_front();
      int unsigned tag = tag_pool.pop_front();
      tag_of_cid[cid] = tag;
      cid_of_tag[tag] = cid;
    end
  endfunction

  static function int unsigned take_cid();
    int unsigned cid;
    do begin
      cid = next_cid;
      next_cid = (next_cid + 1) % 65536;
    end while (cid_live.exists(cid));
    return cid;
  endfunction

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

  static function void submit(pnf_desc_t desc, output pnf_expect expect_entry, input pnf_ref_page page = null);
    desc.cid = take_cid();
    if (desc.opcode == OPC_PROGRAM && page == null) begin
      page = new();
      page.randomize_contents();
    end
    expect_entry = ref_model.submit(desc, desc.opcode == OPC_PROGRAM ? page : null);
    if (desc.opcode == OPC_PROGRAM) program_page[desc.cid] = page;
    cid_live[desc.cid] = 1'b1;
    outstanding++;
    submitted++;
    cmd_queue.push_back(desc);
  endfunction

  // command stream

  static task cmd_driver();
    bit active = 1'b0;
    pnf_desc_t current = '0;
    forever begin
      @(posedge tb_stream_top.clk);
      if (!tb_stream_top.rst_n || host_stop) begin
        active = 1'b0;
        tb_stream_top.s_cmd_tvalid <= 1'b0;
        continue;
      end
      if (tb_stream_top.s_cmd_tvalid && tb_stream_top.s_cmd_tready) begin
        awaiting_tag.push_back(current.cid);
        assign_tags();
        active = 1'b0;
      end
      if (!active && cmd_queue.size() != 0 && $urandom_range(99) >= cmd_gap_pct) begin
        current = cmd_queue.pop_front();
        active = 1'b1;
      end
      tb_stream_top.s_cmd_tvalid <= active;
      tb_stream_top.s_cmd_tdata <= current;
    end
  endtask

  // write-data stream, pages in request order

  static function bit [WORD_BITS-1:0] page_beat(pnf_ref_page page, int unsigned beat);
    bit [WORD_BITS-1:0] word;
    for (int b = 0; b < WORD_BYTES; b++) begin
      word[8*b+:8] = (beat < HOST_PAGE_BEATS) ? page.data[WORD_BYTES * beat + b] : page.meta[b];
    end
    return word;
  endfunction

  static task wdata_driver();
    bit active = 1'b0;
    bit have_page = 1'b0;
    int unsigned cid = 0;
    int unsigned beat = 0;
    forever begin
      @(posedge tb_stream_top.clk);
      if (!tb_stream_top.rst_n || host_stop) begin
        active = 1'b0;
        have_page = 1'b0;
        beat = 0;
        if (!wdata_early) tb_stream_top.s_wdata_tvalid <= 1'b0;
        continue;
      end
      if (!have_page && request_queue.size() != 0) begin
        cid = request_queue.pop_front();
        have_page = 1'b1;
        if (wdata_early) begin
          // the beat offered before the request becomes the page's first beat
          if (cid != early_cid) fail($sformatf("first data request is for cid %0d, not %0d", cid, early_cid));
          active = 1'b1;
          wdata_early = 1'b0;
        end
      end
      if (tb_stream_top.s_wdata_tvalid && tb_stream_top.s_wdata_tready) begin
        if (!have_page) begin
          fail("s_wdata took a beat before its data request");
        end else begin
          if (tb_stream_top.cycle - wdata_offered_at > wdata_longest_wait) begin
            wdata_longest_wait = tb_stream_top.cycle - wdata_offered_at;
          end
          active = 1'b0;
          beat++;
          if (beat == HOST_PAGE_BEATS + 1) begin
            page_sent_cycle[cid] = tb_stream_top.cycle;
            have_page = 1'b0;
            beat = 0;
          end
        end
      end
      if (!have_page && request_queue.size() != 0) begin
        cid = request_queue.pop_front();
        have_page = 1'b1;
      end
      if (wdata_early) begin
        tb_stream_top.s_wdata_tvalid <= 1'b1;
        tb_stream_top.s_wdata_tdata <= page_beat(program_page[early_cid], 0);
        tb_stream_top.s_wdata_tlast <= 1'b0;
        continue;
      end
      wdata_cid = cid;
      wdata_beat = beat;
      if (!active && have_page && !(wdata_hold && cid == wdata_hold_cid && beat >= wdata_hold_beat) &&
          $urandom_range(99) >= wdata_gap_pct) begin
        active = 1'b1;
        wdata_offered_at = tb_stream_top.cycle;
      end
      tb_stream_top.s_wdata_tvalid <= active;
      if (have_page) begin
        tb_stream_top.s_wdata_tdata <= page_beat(program_page[cid], beat);
        tb_stream_top.s_wdata_tlast <= (beat == HOST_PAGE_BEATS);
      end
    end
  endtask

  // read-data stream

  static task rdata_sink();
    bit in_packet = 1'b0;
    int unsigned packet_tag = 0;
    bit packet_meta = 1'b0;
    int unsigned packet_slot = 0;
    int unsigned packet_beat = 0;
    forever begin
      @(posedge tb_stream_top.clk);
      if (!tb_stream_top.rst_n) begin
        in_packet = 1'b0;
        tb_stream_top.m_rdata_tready <= 1'b0;
        continue;
      end
      if (tb_stream_top.m_rdata_tvalid && tb_stream_top.m_rdata_tready) begin
        int unsigned tag = tb_stream_top.m_rdata_tuser[TAG_W-1:0];
        bit meta = tb_stream_top.m_rdata_tuser[TAG_W];
        int unsigned slot = tb_stream_top.m_rdata_tuser[TAG_W+1+:SLOT_W];
        pnf_read_capture read;
        if (!cid_of_tag.exists(tag) || !cid_live.exists(cid_of_tag[tag])) begin
          fail($sformatf("read data beat for tag %0d, which no command in flight holds", tag));
        end
        if (in_packet && (tag != packet_tag || meta != packet_meta || (!meta && slot != packet_slot))) begin
          fail($sformatf("read data packet of tag %0d slot %0d meta %0d interrupted by tag %0d slot %0d meta %0d",
                         packet_tag, packet_slot, packet_meta, tag, slot, meta));
        end
        if (!in_packet) begin
          in_packet = 1'b1;
          packet_tag = tag;
          packet_meta = meta;
          packet_slot = slot;
          packet_beat = 0;
          if (!capture.exists(tag)) capture[tag] = new();
          read = capture[tag];
          if (read.meta_seen) fail($sformatf("tag %0d: packet after the metadata packet", tag));
          if (!meta && int'(slot) <= read.last_slot) begin
            fail($sformatf("tag %0d: slot %0d packet after slot %0d", tag, slot, read.last_slot));
          end
        end
        read = capture[packet_tag];
        if (meta) begin
          if (slot != 0) fail($sformatf("tag %0d: metadata beat with slot field %0d", tag, slot));
          read.meta = tb_stream_top.m_rdata_tdata;
          read.meta_seen = 1'b1;
        end else if (packet_beat < SLOT_BEATS) begin
          read.words[slot][packet_beat] = tb_stream_top.m_rdata_tdata;
        end
        read.last_cycle = tb_stream_top.cycle;
        if (tb_stream_top.m_rdata_tlast != (meta || packet_beat == SLOT_BEATS - 1)) begin
          fail($sformatf("tag %0d slot %0d meta %0d beat %0d: tlast %0d", tag, slot, meta, packet_beat,
                         tb_stream_top.m_rdata_tlast));
        end
        packet_beat++;
        if (meta || packet_beat == SLOT_BEATS) begin
          in_packet = 1'b0;
          if (!meta) begin
            read.slot_seen[slot] = 1'b1;
            read.last_slot = slot;
          end
        end
      end
      tb_stream_top.m_rdata_tready <= ($urandom_range(99) >= rdata_stall_pct);
    end
  endtask

  // completion stream

  static task cmpl_sink();
    forever begin
      @(posedge tb_stream_top.clk);
      if (!tb_stream_top.rst_n) begin
        tb_stream_top.m_cmpl_tready <= 1'b0;
        continue;
      end
      if (tb_stream_top.m_cmpl_tvalid && tb_stream_top.m_cmpl_tready) begin
        pnf_cqe_t cqe = pnf_cqe_t'(tb_stream_top.m_cmpl_tdata);
        if (cqe.status == ST_DATA_REQUEST) begin
          data_request(cqe);
        end else begin
          pnf_pending_cqe_t pending;
          tag_pool.push_back(cqe.tag);
          assign_tags();
          pending.cqe = cqe;
          pending.cycle = tb_stream_top.cycle;
          judge_queue.push_back(pending);
        end
      end
      tb_stream_top.m_cmpl_tready <= ($urandom_range(99) >= cmpl_stall_pct);
    end
  endtask

  static function void data_request(pnf_cqe_t cqe);
    checks++;
    if (!cid_live.exists(cqe.cid) || !program_page.exists(cqe.cid)) begin
      fail($sformatf("data request for cid %0d, which is no program in flight", cqe.cid));
      return;
    end
    if (requested.exists(cqe.cid)) fail($sformatf("second data request for cid %0d", cqe.cid));
    if (!tag_of_cid.exists(cqe.cid) || cqe.tag != tag_of_cid[cqe.cid]) begin
      fail($sformatf("data request for cid %0d carries tag %0d, the host expects %0d", cqe.cid, cqe.tag,
                     tag_of_cid.exists(cqe.cid) ? tag_of_cid[cqe.cid] : -1));
    end
    if (cqe.phase != 0 || cqe.sq_head != 0 || cqe.retry_steps != 0 || cqe.max_corrected != 0 || cqe.fail_map != 0 ||
        cqe.info != 0 || cqe.rsvd0 != 0 || cqe.rsvd3 != 0) begin
      fail($sformatf("data request for cid %0d has fields other than cid, tag and status set", cqe.cid));
    end
    requested[cqe.cid] = 1'b1;
    request_queue.push_back(cqe.cid);
    request_order.push_back(cqe.cid);
  endfunction

  // judge completions one clock after they were taken, so that every beat before them is in
  static task judge();
    forever begin
      @(posedge tb_stream_top.clk);
      #1;
      while (judge_queue.size() != 0) begin
        pnf_pending_cqe_t pending = judge_queue.pop_front();
        judge_cqe(pending.cqe, pending.cycle);
      end
    end
  endtask

  static function void judge_cqe(pnf_cqe_t cqe, longint unsigned cycle);
    pnf_expect expect_entry;
    string where;
    pnf_read_capture read;
    checks++;
    if (!ref_model.by_cid.exists(cqe.cid) || !cid_live.exists(cqe.cid)) begin
      fail($sformatf("completion for cid %0d (tag %0d, status %s) that is not in flight", cqe.cid, cqe.tag,
                     status_name(cqe.status)));
      return;
    end
    expect_entry = ref_model.by_cid[cqe.cid];
    if (cqe_record) cqe_log.push_back(cqe);
    where = $sformatf("cid %0d opcode %0d ch %0d ce %0d lun %0d block %0d page %0d", cqe.cid, expect_entry.desc.opcode,
                      expect_entry.desc.ch, expect_entry.desc.ce, expect_entry.desc.lun, expect_entry.desc.block,
                      expect_entry.desc.page);
    cid_live.delete(cqe.cid);
    expect_entry.completed = 1'b1;
    expect_entry.got_status = cqe.status;
    expect_entry.completed_cycle = cycle;
    completion_cycle[cqe.cid] = cycle;
    outstanding--;
    completed++;
    status_count[cqe.status]++;

    if (!tag_of_cid.exists(cqe.cid) || cqe.tag != tag_of_cid[cqe.cid]) begin
      fail($sformatf("%s: completion tag %0d, the host expects %0d", where, cqe.tag,
                     tag_of_cid.exists(cqe.cid) ? tag_of_cid[cqe.cid] : -1));
    end
    if (cqe.phase != 0 || cqe.sq_head != 0 || cqe.rsvd0 != 0 || cqe.rsvd3 != 0) begin
      fail($sformatf("%s: phase, sq_head or reserved bits not zero", where));
    end
    read = capture.exists(cqe.tag) ? capture[cqe.tag] : null;
    capture.delete(cqe.tag);
    if (read != null) read_end_cycle[cqe.cid] = read.last_cycle;

    // a program's completion follows its whole page
    if (expect_entry.desc.opcode == OPC_PROGRAM) begin
      if (requested.exists(cqe.cid) && (!page_sent_cycle.exists(cqe.cid) || page_sent_cycle[cqe.cid] >= cycle)) begin
        fail($sformatf("%s: completion before the last beat of its page", where));
      end
      if (!requested.exists(cqe.cid) && cqe.status inside {ST_SUCCESS, ST_PROGRAM_FAIL}) begin
        fail($sformatf("%s: status %s without a data request", where, status_name(cqe.status)));
      end
    end

    if (expect_entry.desc.opcode == OPC_READ) begin
      judge_read(expect_entry, cqe, read, cycle, where);
      ref_model.count_error(expect_entry.desc, cqe.status);
      return;
    end
    if (read != null) fail($sformatf("%s: read data packets for a command that is not a read", where));
    if (!expect_entry.allows(cqe.status)) begin
      fail($sformatf("%s: status %s, expected %s", where, status_name(cqe.status), expect_entry.allowed_text()));
    end else if (cqe.status == ST_SUCCESS && (cqe.info & expect_entry.info_mask) != (expect_entry.info & expect_entry.info_mask)) begin
      fail($sformatf("%s: info %08h, expected %08h", where, cqe.info, expect_entry.info));
    end
    if (cqe.retry_steps != 0 || cqe.fail_map != 0) fail($sformatf("%s: retry_steps or fail_map set", where));
    ref_model.resolve(expect_entry, cqe.status);
    ref_model.count_error(expect_entry.desc, cqe.status);
  endfunction

  static function void judge_read(pnf_expect expect_entry, pnf_cqe_t cqe, pnf_read_capture read,
                                     longint unsigned cycle, string where);
    pnf_version_e state;
    pnf_ref_page page = ref_model.expected_read(expect_entry, state);
    if (page == null) expect_entry.allow(ST_UNCORRECTABLE);
    else if (expect_entry.resolve_at_completion) ref_model.read_outcome(expect_entry);
    if (!expect_entry.allows(cqe.status)) begin
      fail($sformatf("%s: status %s, expected %s", where, status_name(cqe.status), expect_entry.allowed_text()));
      return;
    end
    if (read != null && read.last_cycle >= cycle) fail($sformatf("%s: completion not after the last read data beat", where));
    if (cqe.status == ST_SUCCESS && cqe.fail_map != 0) fail($sformatf("%s: SUCCESS with fail_map %04h", where, cqe.fail_map));
    if (cqe.status == ST_UNCORRECTABLE && cqe.fail_map == 0) fail($sformatf("%s: UNCORRECTABLE with an empty fail_map", where));
    if (ref_model.ldpc) check_read_info(expect_entry, cqe, where);
    if (!(cqe.status inside {ST_SUCCESS, ST_UNCORRECTABLE})) begin
      if (read != null && read.meta_seen) fail($sformatf("%s: metadata packet for status %s", where, status_name(cqe.status)));
      return;
    end
    if (read == null || !read.meta_seen) begin
      fail($sformatf("%s: no metadata packet", where));
      return;
    end
    if (read.slot_seen != ~cqe.fail_map) begin
      fail($sformatf("%s: slot packets %04h, expected every slot outside fail_map %04h", where, read.slot_seen, cqe.fail_map));
    end
    if (page != null) begin
      int unsigned bad = 0;
      int first_bad = -1;
      // bounds known only at run time keep these loops rolled in the simulator
      int unsigned slots = page.data.size() / SLOT_DATA_BYTES;
      int unsigned beats = page.data.size() / (SLOTS_PER_PAGE * WORD_BYTES);
      for (int k = 0; k < slots; k++) begin
        if (cqe.fail_map[k] || !read.slot_seen[k]) continue;
        for (int j = 0; j < beats; j++) begin
          bit [WORD_BITS-1:0] want = page_beat(page, k * SLOT_BEATS + j);
          if (read.words[k][j] != want) begin
            bad++;
            if (first_bad < 0) first_bad = k * SLOT_BEATS + j;
          end
        end
        if (read.meta[16*k+:16] != {page.meta[2*k+1], page.meta[2*k]}) begin
          bad++;
          if (first_bad < 0) first_bad = HOST_PAGE_BEATS + k;
        end
      end
      if (bad != 0) fail($sformatf("%s: %0d beats or metadata pairs differ, first at %0d", where, bad, first_bad));
      if (expect_entry.retry_steps >= 0 && cqe.retry_steps != expect_entry.retry_steps) begin
        fail($sformatf("%s: retry_steps %0d, expected %0d", where, cqe.retry_steps, expect_entry.retry_steps));
      end
      if (expect_entry.fail_map >= 0 && cqe.fail_map != expect_entry.fail_map[15:0]) begin
        fail($sformatf("%s: fail_map %04h, expected %04h", where, cqe.fail_map, expect_entry.fail_map[15:0]));
      end
    end
  endfunction

  static function pnf_cqe_t completion_of(int unsigned cid);
    for (int i = cqe_log.size() - 1; i >= 0; i--) if (cqe_log[i].cid == cid) return cqe_log[i];
    fail($sformatf("no completion entry recorded for cid %0d", cid));
    return '0;
  endfunction

  // stream rules seen at the ports

  static task port_checker();
    bit rdata_held = 1'b0;
    bit cmpl_held = 1'b0;
    bit [WORD_BITS-1:0] rdata_data;
    bit [TAG_W+SLOT_W:0] rdata_user;
    bit rdata_last;
    bit [$bits(pnf_cqe_t)-1:0] cmpl_data;
    forever begin
      @(posedge tb_stream_top.clk);
      if (!tb_stream_top.rst_n) begin
        if (tb_stream_top.s_cmd_tready || tb_stream_top.s_wdata_tready || tb_stream_top.m_rdata_tvalid ||
            tb_stream_top.m_cmpl_tvalid) begin
          reset_violations++;
        end
        rdata_held = 1'b0;
        cmpl_held = 1'b0;
        continue;
      end
      if (rdata_held && (!tb_stream_top.m_rdata_tvalid || tb_stream_top.m_rdata_tdata != rdata_data ||
                         tb_stream_top.m_rdata_tuser != rdata_user || tb_stream_top.m_rdata_tlast != rdata_last)) begin
        hold_violations++;
      end
      if (cmpl_held && (!tb_stream_top.m_cmpl_tvalid || tb_stream_top.m_cmpl_tdata != cmpl_data)) hold_violations++;
      rdata_held = tb_stream_top.m_rdata_tvalid && !tb_stream_top.m_rdata_tready;
      rdata_data = tb_stream_top.m_rdata_tdata;
      rdata_user = tb_stream_top.m_rdata_tuser;
      rdata_last = tb_stream_top.m_rdata_tlast;
      cmpl_held = tb_stream_top.m_cmpl_tvalid && !tb_stream_top.m_cmpl_tready;
      cmpl_data = tb_stream_top.m_cmpl_tdata;
    end
  endtask

  // waiting

  static task wait_quiet(int unsigned limit = 1_000_000);
    longint unsigned start = tb_stream_top.cycle;
    while ((outstanding != 0 || judge_queue.size() != 0) && tb_stream_top.cycle - start < limit) clocks(64);
    if (outstanding != 0) begin
      fail($sformatf("%0d commands never completed within %0d clocks", outstanding, limit));
      give_up();
    end
  endtask

  static task wait_done(pnf_expect expect_entry, int unsigned limit = 400_000);
    longint unsigned start = tb_stream_top.cycle;
    while (!expect_entry.completed && tb_stream_top.cycle - start < limit) clocks(16);
    if (!expect_entry.completed) begin
      fail($sformatf("cid %0d (opcode %0d ch %0d) did not complete within %0d clocks", expect_entry.desc.cid,
                     expect_entry.desc.opcode, expect_entry.desc.ch, limit));
      give_up();
    end
  endtask

  static task give_up();
    int unsigned listed = 0;
    foreach (cid_live[cid]) begin
      pnf_expect e = ref_model.by_cid[cid];
      if (listed++ < 20) begin
        note($sformatf("  missing cid %0d opcode %0d ch %0d ce %0d lun %0d block %0d page %0d requested %0d", cid,
                       e.desc.opcode, e.desc.ch, e.desc.ce, e.desc.lun, e.desc.block, e.desc.page,
                       requested.exists(cid)));
      end
    end
    finish_test();
  endtask

  static function void set_nand_times(longint unsigned t_r, longint unsigned t_prog, longint unsigned t_bers);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tb_stream_top.phy_times[ch].t_r = t_r;
      tb_stream_top.phy_times[ch].t_prog = t_prog;
      tb_stream_top.phy_times[ch].t_bers = t_bers;
    end
  endfunction

  static function void model_checks();
    int unsigned total = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check(tb_stream_top.busy_errors[ch] == 0, $sformatf("channel %0d: %0d commands reached a busy LUN", ch,
                                                          tb_stream_top.busy_errors[ch]));
      check(tb_stream_top.epoch_errors[ch] == 0, $sformatf("channel %0d: %0d bus cycles mixed epochs", ch,
                                                           tb_stream_top.epoch_errors[ch]));
      total += tb_stream_top.model_errors[ch];
    end
    check(total == 0, $sformatf("PHY and NAND models reported %0d errors", total));
    check(reset_violations == 0, $sformatf("%0d clocks with a stream ready or valid high in reset", reset_violations));
    check(hold_violations == 0, $sformatf("%0d clocks in which a stream output changed before its transfer", hold_violations));
    check(tb_stream_top.u_axil.errors == 0, $sformatf("AXI-Lite master saw %0d hung transfers", tb_stream_top.u_axil.errors));
  endfunction

  static task check_tags_free(int unsigned limit = 20_000);
    logic [31:0] status;
    longint unsigned start = tb_stream_top.cycle;
    do begin
      reg_read(REG_GLOBAL_STATUS, status);
      if (status[24:16] == NUM_TAGS) break;
      clocks(64);
    end while (tb_stream_top.cycle - start < limit);
    check(status[24:16] == NUM_TAGS, $sformatf("GLOBAL_STATUS.TAGS_FREE is %0d after every completion", status[24:16]));
    check(tag_pool.size() == NUM_TAGS, $sformatf("host tag sequence holds %0d free tags", tag_pool.size()));
  endtask

  static function void gap_summary();
    longint unsigned ready_gaps = 0;
    longint unsigned busy_gaps = 0;
    longint ready_closest = longint'(1) << 40;
    longint busy_closest = longint'(1) << 40;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ready_gaps += tb_stream_top.rr_checks[ch];
      busy_gaps += tb_stream_top.wb_checks[ch];
      if (tb_stream_top.rr_closest[ch] < ready_closest) ready_closest = tb_stream_top.rr_closest[ch];
      if (tb_stream_top.wb_closest[ch] < busy_closest) busy_closest = tb_stream_top.wb_closest[ch];
    end
    note($sformatf("PHY models checked %0d t_rr gaps and %0d t_wb gaps", ready_gaps, busy_gaps));
    if (ready_gaps != 0) note($sformatf("closest t_rr gap: %0d clocks over the profile", ready_closest));
    if (busy_gaps != 0) note($sformatf("closest t_wb gap: %0d clocks over the profile", busy_closest));
  endfunction

  static task finish_test();
    clocks(4);
    model_checks();
    if (outstanding != 0) fail($sformatf("%0d commands still outstanding at the end", outstanding));
    if (request_queue.size() != 0) fail($sformatf("%0d requested pages never sent", request_queue.size()));
    if (capture.size() != 0) fail($sformatf("read data of %0d tags without a completion", capture.size()));
    for (int ch = 0; ch < NUM_CH; ch++) note($sformatf("channel %0d: %0d data beats", ch, tb_stream_top.data_beats[ch]));
    gap_summary();
    note($sformatf("submitted %0d completed %0d checks %0d", submitted, completed, checks));
    for (int st = 0; st < 16; st++) if (status_count[st] != 0) $display("COVER status_%s %0d", status_name(st), status_count[st]);
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    ldpc_summary();
    if (failures == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL (%0d failures)", test_name, failures);
    $finish;
  endtask

  static function void watchdog_expired();
    model_checks();
    $display("TEST %s FAIL (watchdog, %0d outstanding)", test_name, outstanding);
    $finish;
  endfunction

  static task bring_up();
    wait_init();
  endtask

`include "test_stream.svh"
`include "stream_env.svh"
`include "test_stream_commit_dout.svh"
`include "test_stream_all_features.svh"
`include "test_stream_retry_swap.svh"
`include "test_stream_suspend_limit.svh"
`include "test_stream_die_reset.svh"
`include "test_stream_offline.svh"
`include "test_stream_commit_cost.svh"
`include "test_stream_status.svh"
`include "test_stream_abort_owed.svh"
`define PNF_TB tb_stream_top
`include "ldpc_env.svh"
`include "test_stream_ldpc_main_path.svh"
`include "test_stream_ldpc_throughput.svh"
`include "soft_patterns.svh"
`include "test_stream_soft.svh"
`include "soft_stop_env.svh"
`include "test_stream_soft_stop_info.svh"
`include "test_stream_port_timing.svh"

  static task run();
    failures = 0;
    checks = 0;
    next_cid = 1;
    submitted = 0;
    completed = 0;
    reset_violations = 0;
    hold_violations = 0;
    host_stop = 1'b0;
    wdata_early = 1'b0;
    wdata_hold = 1'b0;
    wdata_longest_wait = 0;
    cmd_gap_pct = 0;
    wdata_gap_pct = 0;
    rdata_stall_pct = 0;
    cmpl_stall_pct = 0;
    tb_stream_top.s_cmd_tvalid = 1'b0;
    tb_stream_top.s_cmd_tdata = '0;
    tb_stream_top.s_wdata_tvalid = 1'b0;
    tb_stream_top.s_wdata_tdata = '0;
    tb_stream_top.s_wdata_tlast = 1'b0;
    tb_stream_top.m_rdata_tready = 1'b0;
    tb_stream_top.m_cmpl_tready = 1'b0;
    // a falling edge at time zero so that the asynchronous resets act at once
    tb_stream_top.rst_n = 1'b1;
    #1;
    tb_stream_top.rst_n = 1'b0;
    host_reset_state();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "stream_main_path";
    wait (tb_stream_top.models_ready);
    fork
      cmd_driver();
      wdata_driver();
      rdata_sink();
      cmpl_sink();
      judge();
      port_checker();
    join_none
    case (test_name)
      "stream_main_path": test_stream_main_path();
      "stream_review": test_stream_review();
      "stream_random": test_stream_random();
      "stream_reset": test_stream_reset();
      "stream_throughput": test_stream_throughput();
      "stream_all_features": test_stream_all_features();
      "stream_commit_dout": test_stream_commit_dout();
      "stream_retry_swap": test_stream_retry_swap();
      "stream_suspend_limit": test_stream_suspend_limit();
      "stream_die_reset": test_stream_die_reset();
      "stream_offline": test_stream_offline();
      "stream_commit_cost": test_stream_commit_cost();
      "stream_commit_cost_long": test_stream_commit_cost(16);
      "stream_status": test_stream_status();
      "stream_abort_owed": test_stream_abort_owed();
      "stream_ldpc_main_path": test_stream_ldpc_main_path();
      "stream_ldpc_throughput": test_stream_ldpc_throughput();
      "stream_soft": test_stream_soft();
      "stream_soft_stop_info": test_stream_soft_stop_info();
      "stream_port_timing": test_stream_port_timing();
      default: fail($sformatf("no test named %s", test_name));
    endcase
    finish_test();
  endtask

  endclass

  function automatic void watchdog_expired();
    pnf_stream_suite::watchdog_expired();
  endfunction

  initial pnf_stream_suite::run();

endmodule

  localparam longint unsigned PAIRS_ERROR_BASE = 64'h0000_0007_4000_0000;
  localparam int unsigned PAIRS_BLOCKER_BLOCK = 300;
  localparam int unsigned PAIRS_BLOCKER_CLOCKS = 20_000;
  localparam int unsigned PAIRS_RETRY_PC = 52;

  static bus_log pairs_logs [NUM_CH];

  // bus cycles of one CE from a log index on, as tokens
  static function void pairs_tokens(int unsigned ch, int unsigned ce, int from, ref string tokens[$]);
    tokens.delete();
    for (int i = from; i < pairs_logs[ch].cycles.size(); i++) begin
      bus_cycle_t c = pairs_logs[ch].cycles[i];
      if (c.ce != ce) continue;
      case (c.kind)
        CYC_CMD: tokens.push_back($sformatf("C%02h", c.value));
        CYC_ADDR: tokens.push_back($sformatf("A%02h", c.value));
        CYC_STAT: tokens.push_back("S");
        CYC_DIN: tokens.push_back("I");
        default: tokens.push_back("O");
      endcase
    end
  endfunction

  static function void pairs_push_row(ref string tokens[$], input bit [23:0] row, input bit with_column);
    if (with_column) begin
      tokens.push_back("A00");
      tokens.push_back("A00");
    end
    for (int b = 0; b < 3; b++) tokens.push_back($sformatf("A%02h", row[8*b+:8]));
  endfunction

  static function void pairs_push_cmd(ref string tokens[$], input bit [7:0] value);
    tokens.push_back($sformatf("C%02h", value));
  endfunction

  // bus cycles of a pair with the reset contents, from the multi-plane section of the sequence table
  static function void pairs_expected(pnf_opcode_e opcode, bit [23:0] first, bit [23:0] second, ref string tokens[$]);
    tokens.delete();
    case (opcode)
      OPC_READ: begin
        pairs_push_cmd(tokens, 8'h00);
        pairs_push_row(tokens, first, 1'b1);
        pairs_push_cmd(tokens, 8'h32);
        pairs_push_cmd(tokens, 8'h00);
        pairs_push_row(tokens, second, 1'b1);
        pairs_push_cmd(tokens, 8'h30);
        pairs_push_cmd(tokens, 8'h06);
        pairs_push_row(tokens, first, 1'b1);
        pairs_push_cmd(tokens, 8'hE0);
        tokens.push_back("O");
        pairs_push_cmd(tokens, 8'h06);
        pairs_push_row(tokens, second, 1'b1);
        pairs_push_cmd(tokens, 8'hE0);
        tokens.push_back("O");
      end
      OPC_PROGRAM: begin
        pairs_push_cmd(tokens, 8'h80);
        pairs_push_row(tokens, first, 1'b1);
        tokens.push_back("I");
        pairs_push_cmd(tokens, 8'h11);
        pairs_push_cmd(tokens, 8'h80);
        pairs_push_row(tokens, second, 1'b1);
        tokens.push_back("I");
        pairs_push_cmd(tokens, 8'h10);
      end
      default: begin
        pairs_push_cmd(tokens, 8'h60);
        pairs_push_row(tokens, first, 1'b0);
        pairs_push_cmd(tokens, 8'h60);
        pairs_push_row(tokens, second, 1'b0);
        pairs_push_cmd(tokens, 8'hD0);
      end
    endcase
    if (opcode != OPC_READ) begin
      pairs_push_cmd(tokens, 8'h78);
      pairs_push_row(tokens, first, 1'b0);
      tokens.push_back("S");
      pairs_push_cmd(tokens, 8'h78);
      pairs_push_row(tokens, second, 1'b0);
      tokens.push_back("S");
    end
  endfunction

  static function int pairs_find(const ref string hay[$], const ref string needle[$]);
    for (int i = 0; i + needle.size() <= hay.size(); i++) begin
      bit match = 1'b1;
      foreach (needle[j]) begin
        if (hay[i+j] != needle[j]) begin
          match = 1'b0;
          break;
        end
      end
      if (match) return i;
    end
    return -1;
  endfunction

  static function string pairs_text(const ref string tokens[$], input int from = 0, input int count = 40);
    string text = "";
    for (int i = from; i < tokens.size() && i < from + count; i++) text = {text, (text == "") ? "" : " ", tokens[i]};
    return text;
  endfunction

  // the two commands ran as one pair, in either order of the planes
  static function bit pairs_ran_as_pair(pnf_expect a, pnf_expect b, int from, string what);
    string seen[$];
    string want[$];
    bit [23:0] row_a = row_of(a.desc.lun, a.desc.block, a.desc.page);
    bit [23:0] row_b = row_of(b.desc.lun, b.desc.block, b.desc.page);
    pairs_tokens(a.desc.ch, a.desc.ce, from, seen);
    pairs_expected(pnf_opcode_e'(a.desc.opcode), row_a, row_b, want);
    if (pairs_find(seen, want) >= 0) begin
      note($sformatf("%s: pair on the bus, first plane row %06h (cid %0d)", what, row_a, a.desc.cid));
      return 1'b1;
    end
    pairs_expected(pnf_opcode_e'(a.desc.opcode), row_b, row_a, want);
    if (pairs_find(seen, want) >= 0) begin
      note($sformatf("%s: pair on the bus, first plane row %06h (cid %0d)", what, row_b, b.desc.cid));
      return 1'b1;
    end
    fail($sformatf("%s: no multi-plane sequence for rows %06h and %06h on ch %0d ce %0d, bus shows: %s", what, row_a,
                   row_b, a.desc.ch, a.desc.ce, pairs_text(seen)));
    return 1'b0;
  endfunction

  // no confirm of a first plane (32h, 11h, or 60h after an erase row) since the log index
  static function void pairs_check_single(pnf_expect a, pnf_expect b, int from, string what);
    string seen[$];
    int unsigned singles = 0;
    pairs_tokens(a.desc.ch, a.desc.ce, from, seen);
    foreach (seen[i]) begin
      if (seen[i] == "C32" || seen[i] == "C11") begin
        fail($sformatf("%s: a multi-plane confirm %s on the bus: %s", what, seen[i], pairs_text(seen, i > 8 ? i - 8 : 0)));
        return;
      end
      if (seen[i] == "C60" && i >= 4 && seen[i-4] == "C60") begin
        fail($sformatf("%s: a multi-plane erase on the bus: %s", what, pairs_text(seen, i - 4)));
        return;
      end
      if (seen[i] inside {"C30", "C10", "Cd0"}) singles++;
    end
    check(singles >= 2, $sformatf("%s: %0d array operations on the bus, expected two single-plane ones", what, singles));
  endfunction

  // two commands under one doorbell, so that they reach the scheduler together
  static task pairs_submit_two(pnf_desc_t a, pnf_desc_t b, output pnf_expect ea, output pnf_expect eb,
                               input pnf_ref_page page_a = null, input pnf_ref_page page_b = null);
    doorbell_holds++;
    submit(a, ea, page_a, 0, 1'b0);
    submit(b, eb, page_b, 0, 1'b0);
    doorbell_holds--;
    doorbell();
  endtask

  static function pnf_desc_t pairs_desc(pnf_opcode_e opcode, int unsigned ch, int unsigned ce, int unsigned lun,
                                        int unsigned block, int unsigned page = 0, bit flag = 1'b1,
                                        bit scramble = 1'b0);
    pnf_desc_t desc = make_desc(opcode, ch, ce, lun, block, page, 9, scramble);
    desc.flags[FLAG_MULTI_PLANE] = flag;
    return desc;
  endfunction

  // an unpaired erase that keeps the lun busy until the commands behind it are queued
  static task pairs_blocker(int unsigned ch, int unsigned ce, int unsigned lun, output pnf_expect e);
    longint unsigned t_bers = tb_top.phy_times[ch].t_bers;
    tb_top.phy_times[ch].t_bers = PAIRS_BLOCKER_CLOCKS;
    submit(make_desc(OPC_ERASE, ch, ce, lun, PAIRS_BLOCKER_BLOCK), e);
    wait_lun_kind(ch, ce, lun, KIND_ERASE);
    tb_top.phy_times[ch].t_bers = t_bers;
  endtask

  // Memory back-pressure of another case can hold a descriptor fetch for thousands of clocks, so
  // the stimulus is only valid once the front end has taken every descriptor rung so far.
  static task pairs_queued_behind(int unsigned ch, int unsigned ce, int unsigned lun, string what);
    int unsigned mark = sq_tail;
    logic [31:0] head;
    longint unsigned start = tb_top.cycle;
    forever begin
      reg_read(REG_SQ_HEAD, head);
      if ((int'(head[14:0]) + sq_entries - mark) % sq_entries <= (sq_tail + sq_entries - mark) % sq_entries) break;
      if (tb_top.cycle - start > 100_000) break;
      clocks(32);
    end
    clocks(64);
    check(tb_top.targets[ch][ce].lun[lun].busy(model_now(ch)),
          $sformatf("%s: the blocking erase ended before the commands behind it were taken", what));
  endtask

  // pair expected by the reference model, run on a blocked lun and checked on the bus
  static task pairs_run(pnf_desc_t a, pnf_desc_t b, output pnf_expect ea, output pnf_expect eb, input string what,
                        input pnf_ref_page page_a = null, input pnf_ref_page page_b = null, input bit block = 1'b1,
                        input int expect_pair = -1);
    pnf_expect blocker;
    int from = pairs_logs[a.ch].cycles.size();
    if (block) pairs_blocker(a.ch, a.ce, a.lun, blocker);
    pairs_submit_two(a, b, ea, eb, page_a, page_b);
    if (block) pairs_queued_behind(a.ch, a.ce, a.lun, what);
    wait_done(ea, 400_000);
    wait_done(eb, 400_000);
    if (block) wait_done(blocker);
    if (expect_pair < 0 ? pnf_ref_model::pairs_with(a, b) : expect_pair != 0) void'(pairs_ran_as_pair(ea, eb, from, what));
    else pairs_check_single(ea, eb, from, what);
  endtask

  // erase pair on a channel: both blocks erased, both halves complete SUCCESS
  // With plane 1 first, its lower tag makes it the first command of the pair, which pairs with plane 0.
  static task pairs_erase(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block,
                          bit plane_1_first = 1'b0);
    pnf_expect ea;
    pnf_expect eb;
    pnf_desc_t plane_0 = pairs_desc(OPC_ERASE, ch, ce, lun, block);
    pnf_desc_t plane_1 = pairs_desc(OPC_ERASE, ch, ce, lun, block + 1);
    string what = $sformatf("ch %0d erase pair of blocks %0d and %0d%s", ch, block, block + 1,
                            plane_1_first ? ", plane 1 first" : "");
    program_page(ch, ce, lun, block, 0, 9);
    program_page(ch, ce, lun, block + 1, 0, 9);
    if (plane_1_first) begin
      pairs_run(plane_1, plane_0, ea, eb, what);
      check(ea.got_tag < eb.got_tag, $sformatf("%s: plane 1 has tag %0d and plane 0 the lower tag %0d", what,
                                               ea.got_tag, eb.got_tag));
    end else begin
      pairs_run(plane_0, plane_1, ea, eb, what);
    end
    for (int k = 0; k < 2; k++) begin
      check(!tb_top.targets[ch][ce].page_written(lun, row_of(lun, block + k, 0)),
            $sformatf("%s: block %0d is not erased in the array", what, block + k));
    end
    hit("pair_erase");
  endtask

  // one plane of an erase pair fails, the other is erased
  static task pairs_erase_fail(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect ea;
    pnf_expect eb;
    pnf_desc_t failing = pairs_desc(OPC_ERASE, ch, ce, lun, block + 1);
    string what = $sformatf("ch %0d erase pair with block %0d failing", ch, block + 1);
    program_page(ch, ce, lun, block, 0, 9);
    tb_top.targets[ch][ce].fail_erase(lun, row_of(lun, block + 1, 0));
    ref_model.fault_at(pnf_ref_model::block_key(failing)).erase_fail = 1'b1;
    pairs_run(pairs_desc(OPC_ERASE, ch, ce, lun, block), failing, ea, eb, what);
    check(ea.got_status == ST_SUCCESS && eb.got_status == ST_ERASE_FAIL,
          $sformatf("%s: halves completed %s and %s, expected SUCCESS and ERASE_FAIL", what, status_name(ea.got_status),
                    status_name(eb.got_status)));
    check(!tb_top.targets[ch][ce].page_written(lun, row_of(lun, block, 0)),
          $sformatf("%s: block %0d is not erased in the array", what, block));
    hit("pair_erase_fail_half");
  endtask

  // program pair and read pair of the same pages, data checked in the array and on read-back
  static task pairs_program_read(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block,
                                 int unsigned page, bit scramble);
    pnf_expect ea;
    pnf_expect eb;
    pnf_ref_page pages [2];
    pnf_desc_t descs [2];
    string what = $sformatf("ch %0d program pair of blocks %0d and %0d page %0d", ch, block, block + 1, page);
    foreach (pages[k]) begin
      pages[k] = new();
      pages[k].randomize_contents();
      descs[k] = pairs_desc(OPC_PROGRAM, ch, ce, lun, block + k, page, 1'b1, scramble);
    end
    pairs_run(descs[0], descs[1], ea, eb, what, pages[0], pages[1]);
    foreach (descs[k]) check_raw_page(descs[k], pages[k]);
    hit("pair_program");

    what = $sformatf("ch %0d read pair of blocks %0d and %0d page %0d", ch, block, block + 1, page);
    foreach (descs[k]) descs[k].opcode = OPC_READ;
    pairs_run(descs[0], descs[1], ea, eb, what);
    hit("pair_read");
  endtask

  // one plane of a program pair fails, the other is written
  static task pairs_program_fail(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect ea;
    pnf_expect eb;
    pnf_ref_page page = new();
    pnf_desc_t failing = pairs_desc(OPC_PROGRAM, ch, ce, lun, block, 2);
    pnf_desc_t good = pairs_desc(OPC_PROGRAM, ch, ce, lun, block + 1, 2);
    string what = $sformatf("ch %0d program pair with block %0d failing", ch, block);
    page.randomize_contents();
    tb_top.targets[ch][ce].fail_program(lun, row_of(lun, block, 2));
    ref_model.fault_at(pnf_ref_model::page_key(failing)).program_fail = 1'b1;
    pairs_run(failing, good, ea, eb, what, null, page);
    check(ea.got_status == ST_PROGRAM_FAIL && eb.got_status == ST_SUCCESS,
          $sformatf("%s: halves completed %s and %s, expected PROGRAM_FAIL and SUCCESS", what,
                    status_name(ea.got_status), status_name(eb.got_status)));
    check_raw_page(good, page);
    hit("pair_program_fail_half");
  endtask

  // one half of a read pair has slots past t; no retry table, so it ends UNCORRECTABLE alone
  static task pairs_read_fail(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect ea;
    pnf_expect eb;
    int unsigned counts [SLOTS_PER_PAGE];
    pnf_desc_t failing = pairs_desc(OPC_READ, ch, ce, lun, block, 4);
    pnf_desc_t good = pairs_desc(OPC_READ, ch, ce, lun, block + 1, 4);
    string what = $sformatf("ch %0d read pair with block %0d past t", ch, block);
    program_page(ch, ce, lun, block, 4, 9);
    program_page(ch, ce, lun, block + 1, 4, 9);
    foreach (counts[k]) counts[k] = (k % 5 == 1) ? 80 : k;
    inject_errors(failing, counts);
    pairs_run(failing, good, ea, eb, what);
    check(ea.got_status == ST_UNCORRECTABLE && eb.got_status == ST_SUCCESS,
          $sformatf("%s: halves completed %s and %s, expected UNCORRECTABLE and SUCCESS", what,
                    status_name(ea.got_status), status_name(eb.got_status)));
    hit("pair_read_fail_half");
  endtask

  // The retry program sits in the free addresses above the pair code, which the recovery tests'
  // placement at 40 would overwrite.
  static task pairs_load_retry(int unsigned ch, int unsigned ce, int unsigned lun);
    logic [31:0] program_words [11];
    bit [7:0] offsets[$];
    program_words = '{mi(7, {10'd0, 2'd1, READ_OFFSET_FEATURE, 8'hEF}), mi(5, 28'd4), mi(1, 28'h00), mi(2, 28'h000),
                      mi(1, 28'h30), mi(5, 28'd0), mi(4, 28'h100), mi(0, 0),
                      mi(7, {10'd0, 2'd2, READ_OFFSET_FEATURE, 8'hEF}), mi(5, 28'd4), mi(0, 0)};
    foreach (program_words[i]) reg_write(shadow_reg(ch, BANK_SEQ + 20'(4 * (PAIRS_RETRY_PC + i))), program_words[i]);
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * EP_RETRY_READ_NUM)), 32'h8000_0100 | PAIRS_RETRY_PC);
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * EP_RETRY_RESTORE_NUM)), 32'h8000_0100 | (PAIRS_RETRY_PC + 8));
    offsets.push_back(8'h00);
    for (int k = 1; k <= 7; k++) offsets.push_back(8'(16 * k));
    load_retry_table(ch, ce, lun, offsets);
    set_retry_length(ch, 7);
    commit_channel(ch);
  endtask

  static function bit pairs_same(bit [7:0] a[$], bit [7:0] b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // both halves of a read pair need retries: two single-plane loops, one after the other
  static task pairs_read_retry(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect ea;
    pnf_expect eb;
    int unsigned counts [SLOTS_PER_PAGE];
    pnf_nand_event_t found[$];
    bit [7:0] first_a [$];
    bit [7:0] first_b [$];
    bit [7:0] loop_a [$];
    bit [7:0] loop_b [$];
    bit [7:0] seen [$];
    pnf_desc_t desc_a = pairs_desc(OPC_READ, ch, ce, lun, block, 5);
    pnf_desc_t desc_b = pairs_desc(OPC_READ, ch, ce, lun, block + 1, 5);
    string what = $sformatf("ch %0d read pair with retries on both halves", ch);
    pairs_load_retry(ch, ce, lun);
    program_page(ch, ce, lun, block, 5, 9);
    program_page(ch, ce, lun, block + 1, 5, 9);
    foreach (counts[k]) counts[k] = (k == 2 || k == 5) ? 200 : 20;
    inject_retry_errors(desc_a, counts, 8'h20, 3, 8);
    foreach (counts[k]) counts[k] = (k == 0 || k == 15) ? 200 : 12;
    inject_retry_errors(desc_b, counts, 8'h40, 3, 8);
    start_log(ch, ce);
    pairs_run(desc_a, desc_b, ea, eb, what);
    check(ea.retry_steps == 2 && eb.retry_steps == 4,
          $sformatf("%s: reference model predicts steps %0d and %0d, the case was built for 2 and 4", what,
                    ea.retry_steps, eb.retry_steps));

    // offsets 10h, 20h, then 00h for one loop, 10h to 40h, then 00h for the other, in either order
    for (int k = 1; k <= 2; k++) loop_a.push_back(8'(16 * k));
    loop_a.push_back(8'h00);
    for (int k = 1; k <= 4; k++) loop_b.push_back(8'(16 * k));
    loop_b.push_back(8'h00);
    first_a = {loop_a, loop_b};
    first_b = {loop_b, loop_a};
    offset_writes(ch, ce, found);
    foreach (found[i]) seen.push_back(found[i].value[7:0]);
    check(pairs_same(seen, first_a) || pairs_same(seen, first_b),
          $sformatf("%s: read-offset writes %p, expected the two loops %p and %p one after the other", what, seen,
                    loop_a, loop_b));
    check(count_events(ch, ce, 8'h30, lun) == 1 + 2 + 4 && count_events(ch, ce, 8'h32, lun) == 1,
          $sformatf("%s: %0d 30h and %0d 32h array reads, expected 7 and 1", what, count_events(ch, ce, 8'h30, lun),
                    count_events(ch, ce, 8'h32, lun)));
    tb_top.targets[ch][ce].log_events = 1'b0;
    clear_errors(desc_a);
    clear_errors(desc_b);
    hit("pair_read_retry_both");
  endtask

  // host error on the data of one half: that half HOST_ERROR, the other runs alone
  static task pairs_host_error(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect ea;
    pnf_expect eb;
    pnf_ref_page page = new();
    pnf_desc_t broken = pairs_desc(OPC_PROGRAM, ch, ce, lun, block, 6);
    pnf_desc_t good = pairs_desc(OPC_PROGRAM, ch, ce, lun, block + 1, 6);
    pnf_expect blocker;
    string seen[$];
    string what = $sformatf("ch %0d program pair with a host error on block %0d", ch, block);
    int from = pairs_logs[ch].cycles.size();
    page.randomize_contents();
    host_mem.add_error_range(PAIRS_ERROR_BASE, PAIRS_ERROR_BASE + 64'hFFFF);
    broken.data_ptr = PAIRS_ERROR_BASE;
    pairs_blocker(ch, ce, lun, blocker);
    pairs_submit_two(broken, good, ea, eb, null, page);
    pairs_queued_behind(ch, ce, lun, what);
    only(ea, ST_HOST_ERROR);
    wait_done(blocker);
    wait_done(ea, 400_000);
    wait_done(eb, 400_000);
    check(ea.got_status == ST_HOST_ERROR && eb.got_status == ST_SUCCESS,
          $sformatf("%s: halves completed %s and %s, expected HOST_ERROR and SUCCESS", what, status_name(ea.got_status),
                    status_name(eb.got_status)));
    check(!tb_top.targets[ch][ce].page_written(lun, row_of(lun, block, 6)),
          $sformatf("%s: the failed half reached the array", what));
    check_raw_page(good, page);
    pairs_tokens(ch, ce, from, seen);
    foreach (seen[i]) begin
      if (seen[i] == "C11") fail($sformatf("%s: the partner did not run alone: %s", what, pairs_text(seen)));
    end
    hit("pair_program_host_error");
  endtask

  // abort with a program pair staged: both ABORTED, neither reaches the nand
  static task pairs_abort_staged(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect blocker;
    longint unsigned base_a;
    longint unsigned base_b;
    bit seen_a = 1'b0;
    bit seen_b = 1'b0;
    int unsigned waited = 0;
    string what = $sformatf("ch %0d abort with a program pair staged", ch);
    pairs_blocker(ch, ce, lun, blocker);
    host_mem.backpressure(90, 200, 600);
    pairs_submit_two(pairs_desc(OPC_PROGRAM, ch, ce, lun, block, 0), pairs_desc(OPC_PROGRAM, ch, ce, lun, block + 1, 0),
                     ea, eb);
    base_a = buffer_of(ea.desc.cid);
    base_b = buffer_of(eb.desc.cid);
    // the data reads of both buffers start together when the erase ends, before its completion is seen
    while (!(seen_a && seen_b) && waited < 200_000) begin
      clocks(1);
      waited++;
      if (tb_top.m_axi_arvalid && tb_top.m_axi_araddr >= base_a && tb_top.m_axi_araddr < base_a + PAGE_DATA_BYTES) begin
        seen_a = 1'b1;
      end
      if (tb_top.m_axi_arvalid && tb_top.m_axi_araddr >= base_b && tb_top.m_axi_araddr < base_b + PAGE_DATA_BYTES) begin
        seen_b = 1'b1;
      end
    end
    note($sformatf("%s: data reads of both halves seen %0d clocks after the doorbell", what, waited));
    check(seen_a && seen_b, $sformatf("%s: both programs were staged (seen %0d and %0d)", what, seen_a, seen_b));
    only(ea, ST_ABORTED);
    only(eb, ST_ABORTED);
    reg_write(ch_reg(ch, CH_ABORT), 32'h1);
    wait_sweep_done(ch, 200_000);
    wait_done(blocker);
    wait_done(ea, 200_000);
    wait_done(eb, 200_000);
    host_mem.quiet();
    for (int k = 0; k < 2; k++) begin
      check(!tb_top.targets[ch][ce].page_written(lun, row_of(lun, block + k, 0)),
            $sformatf("%s: block %0d reached the array", what, block + k));
    end
    hit("pair_abort_staged");

    // the channel pairs again afterwards
    pairs_program_read(ch, ce, lun, block, 1, 1'b0);
  endtask

  // a read of another CE submitted while a program pair is staged waits until the pair's status is read
  static task pairs_read_waits(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect read_entry;
    pnf_expect blocker;
    int unsigned other_ce = (ce + 1) % NUM_CE;
    longint unsigned base_a;
    longint unsigned base_b;
    bit seen_a = 1'b0;
    bit seen_b = 1'b0;
    int unsigned waited = 0;
    int from;
    int pair_end = -1;
    int read_start = -1;
    int statuses = 0;
    bit confirmed = 1'b0;
    string what = $sformatf("ch %0d read behind a staged program pair", ch);
    program_page(ch, other_ce, lun, 50, 0, 9);
    from = pairs_logs[ch].cycles.size();
    pairs_blocker(ch, ce, lun, blocker);
    pairs_submit_two(pairs_desc(OPC_PROGRAM, ch, ce, lun, block, 0), pairs_desc(OPC_PROGRAM, ch, ce, lun, block + 1, 0),
                     ea, eb);
    pairs_queued_behind(ch, ce, lun, what);
    base_a = buffer_of(ea.desc.cid);
    base_b = buffer_of(eb.desc.cid);
    while (!(seen_a && seen_b) && waited < 200_000) begin
      clocks(1);
      waited++;
      if (tb_top.m_axi_arvalid && tb_top.m_axi_araddr >= base_a && tb_top.m_axi_araddr < base_a + PAGE_DATA_BYTES) begin
        seen_a = 1'b1;
      end
      if (tb_top.m_axi_arvalid && tb_top.m_axi_araddr >= base_b && tb_top.m_axi_araddr < base_b + PAGE_DATA_BYTES) begin
        seen_b = 1'b1;
      end
    end
    check(seen_a && seen_b, $sformatf("%s: both programs were staged (seen %0d and %0d)", what, seen_a, seen_b));
    submit(make_desc(OPC_READ, ch, other_ce, lun, 50, 0, 9), read_entry);
    wait_done(blocker);
    wait_done(ea, 400_000);
    wait_done(eb, 400_000);
    wait_done(read_entry, 400_000);
    void'(pairs_ran_as_pair(ea, eb, from, what));

    for (int i = from; i < pairs_logs[ch].cycles.size(); i++) begin
      bus_cycle_t c = pairs_logs[ch].cycles[i];
      if (c.ce == ce && c.kind == CYC_CMD && c.value == 8'h10) confirmed = 1'b1;
      if (c.ce == ce && c.kind == CYC_STAT && confirmed) begin
        statuses++;
        if (statuses == 2) pair_end = i;
      end
      if (c.ce == other_ce && c.kind == CYC_CMD && c.value == 8'h00 && read_start < 0) read_start = i;
    end
    check(pair_end >= 0 && read_start > pair_end,
          $sformatf("%s: the read's 00h is bus cycle %0d, the pair's last status read %0d", what, read_start, pair_end));
    hit("pair_program_holds_buffers");
  endtask

  // EP_MP_FIRST cleared in a committed bank turns pairing off
  static task pairs_disabled(int unsigned ch, int unsigned ce, int unsigned lun);
    pnf_expect ea;
    pnf_expect eb;
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * 9)), 32'h0);
    commit_channel(ch);
    pairs_run(pairs_desc(OPC_ERASE, ch, ce, lun, 40), pairs_desc(OPC_ERASE, ch, ce, lun, 41), ea, eb,
              $sformatf("ch %0d erases with EP_MP_FIRST invalid", ch), null, null, 1'b1, 0);
    hit("no_pair_mp_first_invalid");
  endtask

  // abort with an erase pair on the nand and a read chained behind one half
  static task pairs_abort_running(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect e;
    string what = $sformatf("ch %0d abort with an erase pair running", ch);
    int from = pairs_logs[ch].cycles.size();
    pnf_expect blocker;
    program_page(ch, ce, lun, block, 0, 9);
    pairs_blocker(ch, ce, lun, blocker);
    tb_top.phy_times[ch].t_bers = 30_000;
    pairs_submit_two(pairs_desc(OPC_ERASE, ch, ce, lun, block), pairs_desc(OPC_ERASE, ch, ce, lun, block + 1), ea, eb);
    pairs_queued_behind(ch, ce, lun, what);
    wait_done(blocker);
    wait_lun_kind(ch, ce, lun, KIND_ERASE);
    submit(make_desc(OPC_READ, ch, ce, lun, block, 0, 9), e);
    e.allow(ST_ABORTED);
    pairs_queued_behind(ch, ce, lun, what);
    note($sformatf("%s: read cid %0d of block %0d taken", what, e.desc.cid, block));
    reg_write(ch_reg(ch, CH_ABORT), 32'h1);
    note($sformatf("%s: CH_ABORT written", what));
    wait_sweep_done(ch, 200_000);
    wait_done(ea, 200_000);
    wait_done(eb, 200_000);
    wait_done(e, 200_000);
    check(ea.got_status == ST_SUCCESS && eb.got_status == ST_SUCCESS && e.got_status == ST_ABORTED,
          $sformatf("%s: halves %s and %s and the chained read %s, expected SUCCESS, SUCCESS and ABORTED", what,
                    status_name(ea.got_status), status_name(eb.got_status), status_name(e.got_status)));
    void'(pairs_ran_as_pair(ea, eb, from, what));
    tb_top.phy_times[ch].t_bers = 8000;
    hit("pair_abort_running");
  endtask

  // commands that meet every condition but one
  static task pairs_refused(int unsigned ch, int unsigned ce, int unsigned lun);
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect head;
    pnf_desc_t a;
    pnf_desc_t b;
    pnf_expect blocker;
    int from;

    // same plane
    pairs_run(pairs_desc(OPC_ERASE, ch, ce, lun, 60), pairs_desc(OPC_ERASE, ch, ce, lun, 62), ea, eb,
              $sformatf("ch %0d erases of one plane", ch));
    hit("no_pair_same_plane");

    // flag off on one
    pairs_run(pairs_desc(OPC_ERASE, ch, ce, lun, 64), pairs_desc(OPC_ERASE, ch, ce, lun, 65, 0, 1'b0), ea, eb,
              $sformatf("ch %0d erases with one flag off", ch));
    hit("no_pair_flag_off");

    // different pages
    program_page(ch, ce, lun, 66, 1, 9);
    program_page(ch, ce, lun, 67, 2, 9);
    pairs_run(pairs_desc(OPC_READ, ch, ce, lun, 66, 1), pairs_desc(OPC_READ, ch, ce, lun, 67, 2), ea, eb,
              $sformatf("ch %0d reads of different pages", ch));
    hit("no_pair_page");

    // the partner waits behind an erase of its block, which the first read passes
    program_page(ch, ce, lun, 68, 3, 9);
    a = pairs_desc(OPC_READ, ch, ce, lun, 68, 3);
    b = pairs_desc(OPC_READ, ch, ce, lun, 69, 3);
    from = pairs_logs[ch].cycles.size();
    pairs_blocker(ch, ce, lun, blocker);
    doorbell_holds++;
    submit(make_desc(OPC_ERASE, ch, ce, lun, 69), head, null, 0, 1'b0);
    submit(a, ea, null, 0, 1'b0);
    submit(b, eb, null, 0, 1'b0);
    doorbell_holds--;
    doorbell();
    pairs_queued_behind(ch, ce, lun, $sformatf("ch %0d read whose partner is not a chain head", ch));
    wait_done(blocker);
    wait_done(head, 400_000);
    wait_done(ea, 400_000);
    wait_done(eb, 400_000);
    pairs_check_single(ea, eb, from, $sformatf("ch %0d read whose partner is not a chain head", ch));
    hit("no_pair_not_head");
  endtask

  static task pairs_channel(int unsigned ch);
    int unsigned ce = ch;
    int unsigned lun = ch % 2;
    no_suspension(ch, ce);
    pairs_erase(ch, ce, lun, 10 + 2 * ch);
    pairs_erase(ch, ce, lun, 60 + 2 * ch, 1'b1);
    case (ch)
      0: begin
        pairs_program_read(ch, ce, lun, 30, 0, 1'b0);
        pairs_program_read(ch, ce, lun, 30, 1, 1'b1);
      end
      1: begin
        pairs_erase_fail(ch, ce, lun, 30);
        pairs_program_fail(ch, ce, lun, 32);
      end
      2: begin
        pairs_read_fail(ch, ce, lun, 30);
        pairs_read_retry(ch, ce, lun, 36);
      end
      3: pairs_abort_staged(ch, ce, lun, 30);
      4: pairs_abort_running(ch, ce, lun, 30);
      5: pairs_refused(ch, ce, lun);
      6: begin
        pairs_host_error(ch, ce, lun, 30);
        pairs_disabled(ch, ce, lun);
      end
      default: begin
        pairs_program_read(ch, ce, lun, 34, 7, 1'b1);
        pairs_read_waits(ch, ce, lun, 38);
      end
    endcase
  endtask

  static task pairs_start_logs();
    foreach (pairs_logs[ch]) begin
      pairs_logs[ch] = new();
      pairs_logs[ch].ch = ch;
      fork
        automatic int unsigned channel = ch;
        watch_bus(pairs_logs[channel]);
      join_none
    end
  endtask

  static task pairs_stop_logs();
    foreach (pairs_logs[ch]) pairs_logs[ch].stop = 1'b1;
  endtask

  static task test_pairs();
    int only_channel;
    hold_reset();
    set_nand_times(2000, 6000, 8000);
    bring_up();
    read_epochs();
    pairs_start_logs();
    if (!$value$plusargs("PAIRS_CH=%d", only_channel)) only_channel = -1;
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (only_channel >= 0 && ch != only_channel) continue;
          fork
            automatic int unsigned channel = ch;
            pairs_channel(channel);
          join_none
        end
        wait fork;
      end
    join
    pairs_stop_logs();
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

  // program throughput of one lun with and without pairing
  static task pairs_program_run(int unsigned ch, bit flag, int unsigned count, int unsigned first_block,
                                output longint unsigned elapsed, output int unsigned pairs_seen);
    pnf_expect programs[$];
    pnf_expect e;
    longint unsigned start;
    longint unsigned last = 0;
    int unsigned confirms_before = tb_top.targets[ch][0].cmd_count[8'h11];
    pnf_expect blocker;
    pairs_blocker(ch, 0, 0, blocker);
    doorbell_holds++;
    for (int n = 0; n < count; n++) begin
      submit(pairs_desc(OPC_PROGRAM, ch, 0, 0, first_block + n % 2, n / 2, flag), e, null, 0, 1'b0);
      programs.push_back(e);
    end
    doorbell_holds--;
    doorbell();
    pairs_queued_behind(ch, 0, 0, "program throughput");
    wait_done(blocker);
    start = blocker.completed_cycle;
    foreach (programs[i]) begin
      wait_done(programs[i], 2_000_000);
      if (programs[i].completed_cycle > last) last = programs[i].completed_cycle;
    end
    elapsed = last - start;
    pairs_seen = tb_top.targets[ch][0].cmd_count[8'h11] - confirms_before;
  endtask

  static task test_pairs_throughput();
    localparam int unsigned PROGRAMS = 16;
    longint unsigned elapsed [2];
    int unsigned pairs_seen [2];
    real rate [2];
    hold_reset();
    set_nand_times(2000, 8000, 8000);
    host_mem.quiet();
    bring_up();
    no_suspension(0, 0);
    for (int flag = 0; flag < 2; flag++) begin
      pairs_program_run(0, flag, PROGRAMS, 40 + 2 * flag, elapsed[flag], pairs_seen[flag]);
      // pages per clock times 16 KiB at 320 MHz
      rate[flag] = real'(PROGRAMS) * PAGE_DATA_BYTES * 320.0 / real'(elapsed[flag]);
    end
    $display("THROUGHPUT pairs: %0d programs on one lun, tPROG %0d clocks: single-plane %0d clocks (%6.1f MB/s at 320 MHz), paired %0d clocks (%6.1f MB/s), ratio %4.2f",
             PROGRAMS, tb_top.phy_times[0].t_prog, elapsed[0], rate[0], elapsed[1], rate[1], rate[1] / rate[0]);
    check(pairs_seen[0] == 0, $sformatf("%0d multi-plane programs without the flag", pairs_seen[0]));
    check(pairs_seen[1] == PROGRAMS / 2, $sformatf("%0d multi-plane programs of %0d flagged programs, expected %0d",
                                                   pairs_seen[1], PROGRAMS, PROGRAMS / 2));
    hit("pair_program_throughput");
    wait_quiet(200_000);
    check_ring_idle();
  endtask

  localparam int unsigned PAIR_FAULTS_SWEEP_CE = 7;
  localparam int unsigned PAIR_FAULTS_TIMEOUT = 20_000;

  static int unsigned pair_faults_outcomes [string];
  static int pair_faults_first_offset [string];
  static int pair_faults_last_offset [string];

  // token helpers over the bus log of one CE

  static function int pair_faults_token(const ref string tokens[$], input int from, input string value);
    for (int i = (from < 0) ? 0 : from; i < tokens.size(); i++) if (tokens[i] == value) return i;
    return -1;
  endfunction

  // 78h, the row and a status read, at or after from
  static function int pair_faults_status(const ref string tokens[$], input int from, input bit [23:0] row);
    string needle[$];
    pairs_push_cmd(needle, 8'h78);
    pairs_push_row(needle, row, 1'b0);
    needle.push_back("S");
    for (int i = (from < 0) ? 0 : from; i + needle.size() <= tokens.size(); i++) begin
      bit match = 1'b1;
      foreach (needle[j]) begin
        if (tokens[i+j] != needle[j]) begin
          match = 1'b0;
          break;
        end
      end
      if (match) return i;
    end
    return -1;
  endfunction

  // end of a pair's array cycles on the bus, either plane first
  static function int pair_faults_array_op(pnf_expect a, pnf_expect b, const ref string tokens[$]);
    string want[$];
    bit [23:0] rows [2];
    rows[0] = row_of(a.desc.lun, a.desc.block, a.desc.page);
    rows[1] = row_of(b.desc.lun, b.desc.block, b.desc.page);
    for (int order = 0; order < 2; order++) begin
      int found;
      pairs_expected(pnf_opcode_e'(a.desc.opcode), rows[order], rows[1-order], want);
      if (a.desc.opcode != OPC_READ) repeat (10) void'(want.pop_back());
      found = pairs_find(tokens, want);
      if (found >= 0) return found + want.size();
    end
    return -1;
  endfunction

  // event log of one CE
  static function void pair_faults_events(int unsigned ch, int unsigned ce, string what);
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t event_record = tb_top.targets[ch][ce].events[i];
      note($sformatf("%s: event %0d at %0d: %02hh lun %0d value %06h epoch %0d", what, i, event_record.at,
                     event_record.cmd, event_record.lun, event_record.value, event_record.epoch));
    end
  endfunction

  static function string pair_faults_kind(pnf_opcode_e opcode);
    case (opcode)
      OPC_READ: return "read";
      OPC_PROGRAM: return "program";
      default: return "erase";
    endcase
  endfunction

  // stimulus

  // an unpaired erase of a given length that holds the lun while a pair is queued behind it
  static task pair_faults_blocker(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned length,
                                  output pnf_expect e);
    longint unsigned t_bers = tb_top.phy_times[ch].t_bers;
    tb_top.phy_times[ch].t_bers = length;
    submit(make_desc(OPC_ERASE, ch, ce, lun, PAIRS_BLOCKER_BLOCK), e);
    wait_lun_kind(ch, ce, lun, KIND_ERASE);
    tb_top.phy_times[ch].t_bers = t_bers;
  endtask

  // Both halves are queued behind a blocking erase so that they pair, and the task returns in the
  // clock in which the pair's array confirm reaches the lun. A hang kind makes that busy time stick.
  static task pair_faults_start(pnf_desc_t a, pnf_desc_t b, output pnf_expect ea, output pnf_expect eb,
                                input string what, input int unsigned blocker_clocks = 6000,
                                input busy_kind_e hang = KIND_IDLE);
    pnf_expect blocker;
    bit [7:0] confirm = (a.opcode == OPC_READ) ? 8'h30 : (a.opcode == OPC_PROGRAM) ? 8'h10 : 8'hD0;
    int unsigned confirms;
    longint unsigned start;
    pair_faults_blocker(a.ch, a.ce, a.lun, blocker_clocks, blocker);
    if (hang != KIND_IDLE) tb_top.targets[a.ch][a.ce].hang_next(a.lun, hang);
    confirms = tb_top.targets[a.ch][a.ce].cmd_count[confirm];
    pairs_submit_two(a, b, ea, eb);
    pairs_queued_behind(a.ch, a.ce, a.lun, what);
    wait_done(blocker);
    start = tb_top.cycle;
    while (tb_top.targets[a.ch][a.ce].cmd_count[confirm] == confirms && tb_top.cycle - start < 200_000) clocks(1);
    if (tb_top.targets[a.ch][a.ce].cmd_count[confirm] == confirms) begin
      fail($sformatf("%s: the pair's %02hh never reached the lun", what, confirm));
      give_up();
    end
  endtask

  // erase pair suspended for one read, one plane failing

  static task pair_faults_suspend_one(int unsigned ch, int unsigned ce, int unsigned lun);
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect e;
    lun_watch w;
    pnf_nand_lun die = tb_top.targets[ch][ce].lun[lun];
    pnf_desc_t failing = pairs_desc(OPC_ERASE, ch, ce, lun, 21);
    string seen[$];
    int from;
    int erase_end;
    int suspend_at;
    int read_at;
    int resume_at;
    int unsigned suspends;
    int unsigned resumes;
    string what = $sformatf("ch %0d erase pair suspended for a read", ch);

    program_page(ch, ce, lun, 10, 0, 9);
    program_page(ch, ce, lun, 20, 0, 9);
    program_page(ch, ce, lun, 21, 0, 9);
    tb_top.targets[ch][ce].fail_erase(lun, row_of(lun, 21, 0));
    ref_model.fault_at(pnf_ref_model::block_key(failing)).erase_fail = 1'b1;
    tb_top.phy_times[ch].t_bers = 30_000;
    from = pairs_logs[ch].cycles.size();
    pair_faults_start(pairs_desc(OPC_ERASE, ch, ce, lun, 20), failing, ea, eb, what);
    suspends = die.suspend_commands;
    resumes = die.resume_commands;
    start_watch(ch, ce, lun, w);

    clocks(2000);
    submit(make_desc(OPC_READ, ch, ce, lun, 10, 0, 9), e);
    wait_done(e, 200_000);
    wait_done(ea, 400_000);
    wait_done(eb, 400_000);
    w.stop = 1'b1;

    check(ea.got_status == ST_SUCCESS && eb.got_status == ST_ERASE_FAIL,
          $sformatf("%s: halves completed %s and %s, expected SUCCESS and ERASE_FAIL", what, status_name(ea.got_status),
                    status_name(eb.got_status)));
    check(die.suspend_commands - suspends == 1 && die.resume_commands - resumes == 1 && w.suspensions == 1,
          $sformatf("%s: %0d suspend and %0d resume commands, %0d suspensions, expected one of each", what,
                    die.suspend_commands - suspends, die.resume_commands - resumes, w.suspensions));
    check(w.reads.size() == 1 && w.reads[0].suspension == 1,
          $sformatf("%s: %0d reads reached the lun, expected one inside the suspension", what, w.reads.size()));
    check(w.op_ends.size() == 1 && w.reads.size() == 1 && w.op_ends[0] > w.reads[0].at,
          $sformatf("%s: the pair's erase ended %0d times, expected once after the read", what, w.op_ends.size()));
    check(!tb_top.targets[ch][ce].page_written(lun, row_of(lun, 20, 0)), $sformatf("%s: block 20 is not erased", what));
    check(tb_top.targets[ch][ce].page_written(lun, row_of(lun, 21, 0)),
          $sformatf("%s: the failing block 21 lost its page", what));

    // erase, 61h, the read's 00h, D2h, then the status read of each plane
    pairs_tokens(ch, ce, from, seen);
    erase_end = pair_faults_array_op(ea, eb, seen);
    suspend_at = pair_faults_token(seen, erase_end, "C61");
    read_at = pair_faults_token(seen, suspend_at, "C00");
    resume_at = pair_faults_token(seen, read_at, "Cd2");
    check(erase_end >= 0 && suspend_at >= 0 && read_at >= 0 && resume_at >= 0,
          $sformatf("%s: expected the pair's erase, 61h, 00h and D2h in this order, bus shows: %s", what,
                    pairs_text(seen, erase_end < 12 ? 0 : erase_end - 12, 60)));
    if (resume_at >= 0) begin
      check(pair_faults_token(seen, resume_at + 1, "C61") < 0,
            $sformatf("%s: a second 61h after the resume", what));
      check(pair_faults_status(seen, resume_at, row_of(lun, 20, 0)) >= 0 &&
            pair_faults_status(seen, resume_at, row_of(lun, 21, 0)) >= 0,
            $sformatf("%s: no status read of each plane after the resume, bus shows: %s", what,
                      pairs_text(seen, resume_at, 40)));
    end
    hit("pair_faults_suspended");
    tb_top.phy_times[ch].t_bers = 8000;
  endtask

  // one read at a time against an erase pair with a suspend limit of two: the third read waits
  static task pair_faults_suspend_limit(int unsigned ch, int unsigned ce, int unsigned lun);
    localparam int unsigned LIMIT = 2;
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect e;
    pnf_expect last;
    lun_watch w;
    pnf_nand_lun die = tb_top.targets[ch][ce].lun[lun];
    pnf_ref_suspend_plan plan = new(LIMIT, 1);
    int unsigned suspends;
    int unsigned resumes;
    string what = $sformatf("ch %0d erase pair at the suspend limit", ch);

    set_lun_limits(ch, ce, lun, LIMIT, 1);
    for (int page = 0; page <= LIMIT; page++) program_page(ch, ce, lun, 12, page, 9);
    tb_top.phy_times[ch].t_bers = 25_000;
    pair_faults_start(pairs_desc(OPC_ERASE, ch, ce, lun, 22), pairs_desc(OPC_ERASE, ch, ce, lun, 23), ea, eb, what);
    suspends = die.suspend_commands;
    resumes = die.resume_commands;
    start_watch(ch, ce, lun, w);

    clocks(1500);
    for (int n = 0; n <= LIMIT; n++) begin
      if (n == LIMIT && w.op_ends.size() != 0) fail($sformatf("%s: the pair ended before the last read was sent", what));
      submit(make_desc(OPC_READ, ch, ce, lun, 12, n, 9), e);
      wait_done(e, 400_000);
      last = e;
    end
    wait_done(ea, 400_000);
    wait_done(eb, 400_000);
    w.stop = 1'b1;

    check_reads(w, plan, 1'b1, LIMIT + 1, what);
    check(w.suspensions == LIMIT && die.suspend_commands - suspends == LIMIT && die.resume_commands - resumes == LIMIT,
          $sformatf("%s: %0d suspensions, %0d suspend and %0d resume commands, expected %0d of each", what,
                    w.suspensions, die.suspend_commands - suspends, die.resume_commands - resumes, LIMIT));
    check(ea.completed_cycle < last.completed_cycle && eb.completed_cycle < last.completed_cycle,
          $sformatf("%s: the pair did not complete before the read past the limit", what));
    check(ea.got_status == ST_SUCCESS && eb.got_status == ST_SUCCESS,
          $sformatf("%s: halves completed %s and %s", what, status_name(ea.got_status), status_name(eb.got_status)));
    hit("pair_faults_suspend_limit");
    set_lun_limits(ch, ce, lun, 3, 2);
    tb_top.phy_times[ch].t_bers = 8000;
  endtask

  // busy timeout of a pair

  // pair whose array busy time never ends
  static task pair_faults_timeout(int unsigned ch, int unsigned ce, int unsigned lun, pnf_opcode_e opcode);
    localparam int unsigned BLOCK = 30;
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect queued[$];
    pnf_expect e;
    busy_kind_e kind = (opcode == OPC_READ) ? KIND_READ : (opcode == OPC_PROGRAM) ? KIND_PROGRAM : KIND_ERASE;
    int reset_event;
    string what = $sformatf("ch %0d %s pair timeout", ch, pair_faults_kind(opcode));

    program_page(ch, ce, lun, 40, 0, 9);
    if (opcode != OPC_PROGRAM) begin
      program_page(ch, ce, lun, BLOCK, 0, 9);
      program_page(ch, ce, lun, BLOCK + 1, 0, 9);
    end
    start_log(ch, ce);
    pair_faults_start(pairs_desc(opcode, ch, ce, lun, BLOCK), pairs_desc(opcode, ch, ce, lun, BLOCK + 1), ea, eb,
                      what, 5000, kind);
    only(ea, ST_TIMEOUT);
    only(eb, ST_TIMEOUT);

    // a read of another block and one of the first half's page wait behind the pair
    submit(make_desc(OPC_READ, ch, ce, lun, 40, 0, 9), e);
    queued.push_back(e);
    submit(make_desc(OPC_READ, ch, ce, lun, BLOCK, 0, 9), e);
    queued.push_back(e);
    pairs_queued_behind(ch, ce, lun, what);
    wait_done(ea, 400_000);
    wait_done(eb, 400_000);
    foreach (queued[i]) wait_done(queued[i], 400_000);

    check(count_events(ch, ce, 8'hFF) == 1,
          $sformatf("%s: %0d FFh after the timeout, expected 1", what, count_events(ch, ce, 8'hFF)));
    if (count_events(ch, ce, 8'hFF) != 1) pair_faults_events(ch, ce, what);
    reset_event = first_event_after(ch, ce, 0, 8'hFF);
    if (reset_event >= 0) begin
      int unsigned early = 0;
      int unsigned late = 0;
      foreach (tb_top.targets[ch][ce].events[i]) begin
        if (tb_top.targets[ch][ce].events[i].cmd != 8'h30) continue;
        if (i < reset_event) early++;
        else late++;
      end
      check(early == (opcode == OPC_READ ? 1 : 0) && late == queued.size(),
            $sformatf("%s: %0d array reads before the reset and %0d after, expected %0d and %0d", what, early, late,
                      opcode == OPC_READ ? 1 : 0, queued.size()));
    end
    for (int k = 0; k < 2; k++) begin
      bit written = tb_top.targets[ch][ce].page_written(lun, row_of(lun, BLOCK + k, 0));
      check(written == (opcode != OPC_PROGRAM),
            $sformatf("%s: block %0d page 0 %s in the array after the reset", what, BLOCK + k,
                      written ? "is written" : "is erased"));
    end
    tb_top.targets[ch][ce].log_events = 1'b0;
    hit($sformatf("pair_faults_timeout_%s", pair_faults_kind(opcode)));
  endtask

  // die reset of a pair

  // RESET_LUN while a program or erase pair is busy, with reads queued behind it
  static task pair_faults_reset(int unsigned ch, int unsigned ce, int unsigned lun, pnf_opcode_e opcode);
    localparam int unsigned BLOCK = 30;
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect reset;
    pnf_expect queued[$];
    pnf_expect e;
    busy_kind_e kind = (opcode == OPC_PROGRAM) ? KIND_PROGRAM : KIND_ERASE;
    int reset_event;
    string what = $sformatf("ch %0d RESET_LUN on a running %s pair", ch, pair_faults_kind(opcode));

    program_page(ch, ce, lun, 40, 0, 9);
    program_page(ch, ce, lun, 40, 1, 9);
    if (opcode == OPC_ERASE) begin
      program_page(ch, ce, lun, BLOCK, 0, 9);
      program_page(ch, ce, lun, BLOCK + 1, 0, 9);
    end
    tb_top.phy_times[ch].t_prog = 40_000;
    tb_top.phy_times[ch].t_bers = 40_000;
    start_log(ch, ce);
    pair_faults_start(pairs_desc(opcode, ch, ce, lun, BLOCK), pairs_desc(opcode, ch, ce, lun, BLOCK + 1), ea, eb, what);
    only(ea, ST_ABORTED_BY_RESET);
    only(eb, ST_ABORTED_BY_RESET);

    for (int page = 0; page < 2; page++) begin
      submit(make_desc(OPC_READ, ch, ce, lun, 40, page, 9), e);
      queued.push_back(e);
    end
    submit(make_desc(OPC_READ, ch, ce, lun, BLOCK, 0, 9), e);
    queued.push_back(e);
    pairs_queued_behind(ch, ce, lun, what);
    check(tb_top.targets[ch][ce].lun[lun].kind == kind,
          $sformatf("%s: the pair's busy time ended before the reset was sent", what));
    submit(make_desc(OPC_RESET_LUN, ch, ce, lun), reset);
    wait_done(reset, 200_000);
    wait_done(ea, 200_000);
    wait_done(eb, 200_000);
    foreach (queued[i]) wait_done(queued[i], 400_000);

    check(count_events(ch, ce, 8'hFF) == 1,
          $sformatf("%s: %0d FFh on the bus, expected 1", what, count_events(ch, ce, 8'hFF)));
    if (count_events(ch, ce, 8'hFF) != 1) pair_faults_events(ch, ce, what);
    reset_event = first_event_after(ch, ce, 0, 8'hFF);
    if (reset_event >= 0) begin
      int unsigned early = 0;
      int unsigned late = 0;
      foreach (tb_top.targets[ch][ce].events[i]) begin
        if (tb_top.targets[ch][ce].events[i].cmd != 8'h30) continue;
        if (i < reset_event) early++;
        else late++;
      end
      check(early == 0 && late == queued.size(),
            $sformatf("%s: %0d array reads before the reset and %0d after, expected 0 and %0d", what, early, late,
                      queued.size()));
    end
    for (int k = 0; k < 2; k++) begin
      bit written = tb_top.targets[ch][ce].page_written(lun, row_of(lun, BLOCK + k, 0));
      check(written == (opcode == OPC_ERASE),
            $sformatf("%s: block %0d page 0 %s in the array after the reset", what, BLOCK + k,
                      written ? "is written" : "is erased"));
    end
    tb_top.targets[ch][ce].log_events = 1'b0;
    tb_top.phy_times[ch].t_prog = 6000;
    tb_top.phy_times[ch].t_bers = 8000;
    hit($sformatf("pair_faults_reset_%s", pair_faults_kind(opcode)));
  endtask

  // 30h array reads of one row after the first read-offset write
  static function int unsigned pair_faults_retry_reads(int unsigned ch, int unsigned ce, bit [23:0] row);
    int unsigned count = 0;
    bit started = 1'b0;
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t event_record = tb_top.targets[ch][ce].events[i];
      if (event_record.cmd inside {8'hEF, 8'hD5} && event_record.feature_addr == READ_OFFSET_FEATURE) started = 1'b1;
      if (started && event_record.cmd == 8'h30 && event_record.value[23:0] == row) count++;
    end
    return count;
  endfunction

  // RESET_LUN in the retry loop of one half of a read pair
  static task pair_faults_reset_in_retry(int unsigned ch, int unsigned ce, int unsigned lun);
    localparam int unsigned BLOCK = 36;
    localparam int unsigned PAGE = 5;
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect reset;
    int unsigned counts [SLOTS_PER_PAGE];
    pnf_desc_t desc_a = pairs_desc(OPC_READ, ch, ce, lun, BLOCK, PAGE);
    pnf_desc_t desc_b = pairs_desc(OPC_READ, ch, ce, lun, BLOCK + 1, PAGE);
    bit [23:0] row_a = row_of(lun, BLOCK, PAGE);
    pnf_nand_event_t found[$];
    bit [7:0] offsets[$];
    bit [7:0] loop_b[$];
    longint unsigned start;
    int reset_event;
    int loop_at = -1;
    string what = $sformatf("ch %0d RESET_LUN in the retry loop of one half of a read pair", ch);

    pairs_load_retry(ch, ce, lun);
    program_page(ch, ce, lun, BLOCK, PAGE, 9);
    program_page(ch, ce, lun, BLOCK + 1, PAGE, 9);

    // half a never decodes, half b decodes at step 2
    foreach (counts[k]) counts[k] = (k == 3 || k == 9) ? 200 : 5;
    inject_retry_errors(desc_a, counts, 8'h80, 3, 8);
    foreach (counts[k]) counts[k] = (k == 0 || k == 15) ? 200 : 12;
    inject_retry_errors(desc_b, counts, 8'h20, 3, 8);
    start_log(ch, ce);
    pair_faults_start(desc_a, desc_b, ea, eb, what);
    only(ea, ST_ABORTED_BY_RESET);

    start = tb_top.cycle;
    while (pair_faults_retry_reads(ch, ce, row_a) < 2 && tb_top.cycle - start < 400_000) clocks(8);
    check(pair_faults_retry_reads(ch, ce, row_a) >= 2, $sformatf("%s: half a never reached its second retry step", what));
    submit(make_desc(OPC_RESET_LUN, ch, ce, lun), reset);
    wait_done(reset, 200_000);
    wait_done(ea, 400_000);
    wait_done(eb, 400_000);
    check(eb.got_status == ST_SUCCESS, $sformatf("%s: half b completed %s, expected SUCCESS", what,
                                                 status_name(eb.got_status)));
    check(eb.retry_steps == 2, $sformatf("%s: reference model predicts %0d steps for half b, the case was built for 2",
                                         what, eb.retry_steps));

    // restore after the reset, and half b's whole loop
    offset_writes(ch, ce, found);
    foreach (found[i]) offsets.push_back(found[i].value[7:0]);
    loop_b = '{8'h10, 8'h20, 8'h00};
    for (int i = 0; i + 3 <= offsets.size(); i++) begin
      if (offsets[i] == loop_b[0] && offsets[i+1] == loop_b[1] && offsets[i+2] == loop_b[2]) loop_at = i;
    end
    reset_event = first_event_after(ch, ce, 0, 8'hFF);
    check(reset_event >= 0 && loop_at >= 0, $sformatf("%s: no FFh, or no whole loop of half b in the offsets %p", what,
                                                       offsets));
    if (reset_event >= 0) begin
      longint unsigned reset_at = tb_top.targets[ch][ce].events[reset_event].at;
      int restore = -1;
      int next_read = first_event_after(ch, ce, reset_at, 8'h30);
      foreach (found[i]) if (found[i].at > reset_at && restore < 0) restore = i;
      check(restore >= 0 && found[restore].value[7:0] == 8'h00 &&
            (next_read < 0 || found[restore].at < tb_top.targets[ch][ce].events[next_read].at),
            $sformatf("%s: retry entry 0 is not the first offset written after the reset, ahead of the next array read",
                      what));
      if (loop_at >= 0) begin
        if (found[loop_at].at > reset_at) hit("pair_faults_retry_reset_first_loop");
        else hit("pair_faults_retry_reset_second_loop");
      end
    end
    tb_top.targets[ch][ce].log_events = 1'b0;
    clear_errors(desc_a);
    clear_errors(desc_b);
    hit("pair_faults_retry_reset");
  endtask

  // a read of the lun meets the erase pair's terminal events

  // The read's doorbell is placed at a swept offset from the end of the pair's erase busy time, so that
  // across the rounds of every channel the read reaches the scheduler in each clock around the pair's
  // two status reads and two terminal events.
  static task pair_faults_sweep(int unsigned ch, int unsigned rounds, int first_offset, int step);
    int unsigned ce = PAIR_FAULTS_SWEEP_CE;
    int unsigned lun = 0;
    pnf_nand_lun die = tb_top.targets[ch][ce].lun[lun];
    if (ch != 0) begin
      load_suspend_programs(ch);
      channel_epoch[ch] = (channel_epoch[ch] + 1) % 256;
      ref_model.read_bank[ch] = channel_epoch[ch] % 2;
    end
    set_lun_limits(ch, ce, lun, 3, 1);
    program_page(ch, ce, lun, 10, 0, 9);
    tb_top.phy_times[ch].t_r = 1500;
    tb_top.phy_times[ch].t_bers = 3000;

    for (int unsigned k = 0; k < rounds; k++) begin
      int offset = first_offset + int'(k * NUM_CH + ch) * step;
      pnf_expect ea;
      pnf_expect eb;
      pnf_expect e;
      lun_watch w;
      string seen[$];
      longint unsigned end_at;
      longint unsigned sent_at;
      int unsigned suspends;
      int unsigned resumes;
      longint unsigned erases;
      int erase_end;
      int suspend_at;
      int statuses = 0;
      string outcome;
      int from = pairs_logs[ch].cycles.size();
      string what = $sformatf("ch %0d sweep offset %0d", ch, offset);

      pair_faults_start(pairs_desc(OPC_ERASE, ch, ce, lun, 40), pairs_desc(OPC_ERASE, ch, ce, lun, 41), ea, eb, what,
                        4000);
      end_at = die.busy_until;
      suspends = die.suspend_commands;
      resumes = die.resume_commands;
      erases = die.ops_done[KIND_ERASE];
      start_watch(ch, ce, lun, w);
      while (longint'(model_now(ch)) < longint'(end_at) + offset) clocks(1);
      submit(make_desc(OPC_READ, ch, ce, lun, 10, 0, 9), e);
      sent_at = model_now(ch);
      wait_done(e, 200_000);
      wait_done(ea, 200_000);
      wait_done(eb, 200_000);
      w.stop = 1'b1;

      check(ea.got_status == ST_SUCCESS && eb.got_status == ST_SUCCESS,
            $sformatf("%s: halves completed %s and %s", what, status_name(ea.got_status), status_name(eb.got_status)));
      check(die.resume_commands - resumes == w.suspensions && w.suspensions <= 1,
            $sformatf("%s: %0d resumes for %0d suspensions", what, die.resume_commands - resumes, w.suspensions));
      check(die.suspend_commands - suspends <= 1,
            $sformatf("%s: %0d suspend commands, expected at most one", what, die.suspend_commands - suspends));
      check(die.ops_done[KIND_ERASE] - erases == 1,
            $sformatf("%s: the pair's erase ended %0d times", what, die.ops_done[KIND_ERASE] - erases));

      // a 61h that follows both of the pair's status reads was sent for an operation that had ended
      pairs_tokens(ch, ce, from, seen);
      erase_end = pair_faults_array_op(ea, eb, seen);
      suspend_at = pair_faults_token(seen, erase_end, "C61");
      if (suspend_at >= 0) begin
        for (int i = erase_end; i < suspend_at; i++) if (seen[i] == "S") statuses++;
      end
      check(statuses < 2, $sformatf("%s: 61h after both status reads of the pair, bus shows: %s", what,
                                    pairs_text(seen, erase_end, 40)));
      if (w.suspensions != 0) outcome = "suspended";
      else if (suspend_at >= 0 && statuses < 2) outcome = "61h on a ready lun";
      else if (suspend_at >= 0) outcome = "61h after the status reads";
      else outcome = "no suspend";
      begin
        string times = "";
        for (int i = from; i < pairs_logs[ch].cycles.size(); i++) begin
          bus_cycle_t c = pairs_logs[ch].cycles[i];
          longint relative = longint'(c.at) - longint'(end_at);
          if (c.ce != ce || relative < -400) continue;
          if (c.kind == CYC_STAT) times = {times, $sformatf(" S%0d", relative)};
          if (c.kind == CYC_CMD && c.value inside {8'h61, 8'hD2, 8'h00}) times = {times, $sformatf(" %02h:%0d", c.value, relative)};
        end
        note($sformatf("%s: doorbell at %0d from the erase end, %s, bus:%s", what, longint'(sent_at) - longint'(end_at),
                       outcome, times));
      end
      if (!pair_faults_outcomes.exists(outcome)) begin
        pair_faults_outcomes[outcome] = 0;
        pair_faults_first_offset[outcome] = offset;
        pair_faults_last_offset[outcome] = offset;
      end
      pair_faults_outcomes[outcome]++;
      if (offset < pair_faults_first_offset[outcome]) pair_faults_first_offset[outcome] = offset;
      if (offset > pair_faults_last_offset[outcome]) pair_faults_last_offset[outcome] = offset;
    end
    hit("pair_faults_sweep");
  endtask

  // a read of the lun meets a program pair

  // A program pair holds both buffers of its channel until its status has been read, so a read of
  // its lun is never given a suspend and goes to the array only after the pair's two status reads.
  // The read's doorbell is rung mid-tPROG and around the end of the pair's busy time.
  static task pair_faults_program_pair_read(int unsigned ch, int unsigned ce, int unsigned lun);
    int offsets [4] = '{-4000, -100, 0, 40};
    pnf_nand_lun die = tb_top.targets[ch][ce].lun[lun];
    load_suspend_programs(ch);
    channel_epoch[ch] = (channel_epoch[ch] + 1) % 256;
    ref_model.read_bank[ch] = channel_epoch[ch] % 2;
    set_lun_limits(ch, ce, lun, 3, 1);
    program_page(ch, ce, lun, 10, 0, 9);
    foreach (offsets[k]) begin
      pnf_expect ea;
      pnf_expect eb;
      pnf_expect e;
      lun_watch w;
      string seen[$];
      longint unsigned end_at;
      int unsigned suspends;
      int from = pairs_logs[ch].cycles.size();
      int pair_end;
      int read_at;
      int status_a;
      int status_b;
      string what = $sformatf("ch %0d read %0d clocks from the end of a program pair", ch, offsets[k]);

      pair_faults_start(pairs_desc(OPC_PROGRAM, ch, ce, lun, 44 + 2 * k, 3), pairs_desc(OPC_PROGRAM, ch, ce, lun,
                        45 + 2 * k, 3), ea, eb, what, 4000);
      end_at = die.busy_until;
      suspends = die.suspend_commands;
      start_watch(ch, ce, lun, w);
      while (longint'(model_now(ch)) < longint'(end_at) + offsets[k]) clocks(1);
      submit(make_desc(OPC_READ, ch, ce, lun, 10, 0, 9), e);
      wait_done(e, 200_000);
      wait_done(ea, 200_000);
      wait_done(eb, 200_000);
      w.stop = 1'b1;

      check(ea.got_status == ST_SUCCESS && eb.got_status == ST_SUCCESS,
            $sformatf("%s: halves completed %s and %s", what, status_name(ea.got_status), status_name(eb.got_status)));
      check(die.suspend_commands == suspends && w.suspensions == 0,
            $sformatf("%s: %0d suspend commands and %0d suspensions, expected none", what,
                      die.suspend_commands - suspends, w.suspensions));
      for (int plane = 0; plane < 2; plane++) begin
        check(tb_top.targets[ch][ce].page_written(lun, row_of(lun, 44 + 2 * k + plane, 3)),
              $sformatf("%s: block %0d page 3 not written", what, 44 + 2 * k + plane));
      end

      // the pair's array cycles, both status reads, then the read's 00h
      pairs_tokens(ch, ce, from, seen);
      pair_end = pair_faults_array_op(ea, eb, seen);
      read_at = pair_faults_token(seen, pair_end, "C00");
      status_a = pair_faults_status(seen, pair_end, row_of(lun, 44 + 2 * k, 3));
      status_b = pair_faults_status(seen, pair_end, row_of(lun, 45 + 2 * k, 3));
      check(pair_end >= 0 && read_at >= 0 && status_a >= 0 && status_b >= 0 && status_a < read_at && status_b < read_at,
            $sformatf("%s: expected the pair, a status read of each plane and then the read's 00h, bus shows: %s", what,
                      pairs_text(seen, pair_end < 12 ? 0 : pair_end - 12, 60)));
    end
    hit("pair_faults_program_pair_read");
    tb_top.phy_times[ch].t_prog = 6000;
  endtask

  static task pair_faults_channel(int unsigned ch, int unsigned rounds, int first_offset, int step);
    int unsigned ce = 1;
    int unsigned lun = ch % 2;
    case (ch)
      0: begin
        pair_faults_suspend_one(ch, ce, lun);
        pair_faults_suspend_limit(ch, ce, lun);
      end
      1: pair_faults_timeout(ch, ce, lun, OPC_READ);
      2: pair_faults_timeout(ch, ce, lun, OPC_PROGRAM);
      3: pair_faults_timeout(ch, ce, lun, OPC_ERASE);
      4: pair_faults_reset(ch, ce, lun, OPC_PROGRAM);
      5: pair_faults_reset(ch, ce, lun, OPC_ERASE);
      6: pair_faults_reset_in_retry(ch, ce, lun);
      7: pair_faults_program_pair_read(ch, ce, lun);
      default: ;
    endcase
    if (rounds != 0) pair_faults_sweep(ch, rounds, first_offset, step);
  endtask

  static task test_pair_faults();
    int unsigned rounds = 18;
    int first_offset = 0;
    int step = 1;
    int only_channel = -1;
    void'($value$plusargs("SWEEP_ROUNDS=%d", rounds));
    void'($value$plusargs("SWEEP_FROM=%d", first_offset));
    void'($value$plusargs("SWEEP_STEP=%d", step));
    void'($value$plusargs("PAIRS_CH=%d", only_channel));
    hold_reset();
    set_nand_times(1500, 6000, 8000);
    bring_up();
    load_suspend_programs(0);
    read_epochs();
    pairs_start_logs();

    // short read, program and erase timeouts on the timeout channels
    for (int ch = 1; ch <= 3; ch++) begin
      for (int c = TO_READ; c <= TO_ERASE; c++) reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * c)), PAIR_FAULTS_TIMEOUT);
      commit_channel(ch);
    end

    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (only_channel >= 0 && ch != only_channel) continue;
          fork
            automatic int unsigned channel = ch;
            pair_faults_channel(channel, rounds, first_offset, step);
          join_none
        end
        wait fork;
      end
    join
    pairs_stop_logs();
    foreach (pair_faults_outcomes[outcome]) begin
      note($sformatf("sweep: %s in %0d rounds, offsets %0d to %0d", outcome, pair_faults_outcomes[outcome],
                     pair_faults_first_offset[outcome], pair_faults_last_offset[outcome]));
    end
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

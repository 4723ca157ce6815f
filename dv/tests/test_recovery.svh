  static function void slot_counts(output int unsigned counts[SLOTS_PER_PAGE], input int unsigned background,
                                      input bit [15:0] failing, input int unsigned failing_count);
    foreach (counts[k]) counts[k] = failing[k] ? failing_count : background;
  endfunction

  // offsets 16 * k in every table entry k of the luns a test uses
  static function void ladder(output bit [7:0] offsets[$], input int unsigned length, input bit [7:0] first = 8'h00,
                                 input bit [7:0] stride = 8'h10);
    offsets.delete();
    offsets.push_back(8'h00);
    for (int k = 1; k <= length; k++) offsets.push_back(8'(first + stride * k));
  endfunction

  // program a page, give it offset-dependent errors, read it and check the loop on the bus
  static task recovery_read(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block, int unsigned page,
                               int unsigned t_level, int unsigned counts[SLOTS_PER_PAGE], bit [7:0] right,
                               int unsigned floor_count, int unsigned step_count, bit scramble, string what,
                               int expected_steps = -1);
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_READ, ch, ce, lun, block, page, t_level, scramble);
    int unsigned epoch;
    longint unsigned beats;
    longint unsigned want_beats;
    program_page(ch, ce, lun, block, page, t_level, scramble);
    inject_retry_errors(desc, counts, right, floor_count, step_count);
    start_log(ch, ce);
    epoch = channel_epoch[ch];
    beats = tb_top.data_beats[ch];
    submit(desc, e);
    wait_done(e, 600_000);
    beats = tb_top.data_beats[ch] - beats;
    what = $sformatf("%s (ch %0d ce %0d lun %0d t %0d)", what, ch, ce, lun, T_STEP * t_level);
    if (expected_steps >= 0) begin
      check(e.retry_steps == expected_steps, $sformatf("%s: reference model predicts step %0d, the case was built for %0d",
                                                       what, e.retry_steps, expected_steps));
    end
    if (e.retry_steps >= 0) begin
      check_offset_writes(ch, ce, lun, e.retry_bank, epoch, e.retry_steps, what);
      check(count_events(ch, ce, 8'h30, lun) == e.retry_steps + 1,
            $sformatf("%s: %0d array reads on the bus, expected %0d", what, count_events(ch, ce, 8'h30, lun),
                      e.retry_steps + 1));
      hit($sformatf("retry_steps_%0d", e.retry_steps));

      // a retry step moves only the slots that still fail, and each feature write one parameter beat
      want_beats = PAGE_BEATS + PAGE_BEATS / SLOTS_PER_PAGE * e.reread_slots + e.retry_steps + (e.retry_steps != 0);
      check(beats == want_beats, $sformatf("%s: %0d data beats, expected a page, %0d re-read slots and %0d feature writes (%0d)",
                                           what, beats, e.reread_slots, e.retry_steps + (e.retry_steps != 0),
                                           want_beats));
    end
    note($sformatf("%s: status %s, %0d retry steps, fail map %04h", what, status_name(e.got_status), e.retry_steps,
                   e.fail_map));
    tb_top.targets[ch][ce].log_events = 1'b0;
    clear_errors(desc);
  endtask

  // loops that end at different steps, and one that reaches the end of its table
  static task recovery_steps(int unsigned ch);
    int unsigned counts[SLOTS_PER_PAGE];
    slot_counts(counts, 20, 16'h0024, 200);
    recovery_read(ch, 0, 0, 10, 0, 9, counts, 8'h30, 3, 8, 1'b0, "two slots recover at step 3", 3);
    slot_counts(counts, 12, 16'h8001, 200);
    recovery_read(ch, 0, 1, 11, 0, 2, counts, 8'h30, 3, 8, 1'b1, "two slots recover at step 3 with t 16", 3);
    slot_counts(counts, 5, 16'hFFFF, 300);
    recovery_read(ch, 1, 0, 12, 0, 9, counts, 8'h10, 1, 8, 1'b1, "every slot recovers at step 1", 1);
    slot_counts(counts, 30, 16'h0300, 200);
    recovery_read(ch, 1, 1, 13, 0, 9, counts, 8'h7F, 3, 8, 1'b0, "loop reaches the table end", 7);
    slot_counts(counts, 40, 16'h0000, 0);
    recovery_read(ch, 0, 0, 14, 0, 9, counts, 8'h00, 3, 8, 1'b0, "no slot fails", 0);

    // the gradient makes the step depend on t: 24 errors at step 5 fail t 16 and pass t 24
    slot_counts(counts, 6, 16'h0410, 250);
    recovery_read(ch, 1, 0, 15, 0, 3, counts, 8'h60, 8, 1, 1'b0, "one step sooner at t 24", 5);
    recovery_read(ch, 1, 0, 15, 1, 2, counts, 8'h60, 8, 1, 1'b0, "one step later at t 16", 6);
  endtask

  // commit of new retry tables while a loop is in its fifth step; the loop keeps its own bank
  static task recovery_swap(int unsigned ch);
    int unsigned counts[SLOTS_PER_PAGE];
    bit [7:0] offsets[$];
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_READ, ch, 0, 0, 20, 0, 9);
    pnf_nand_event_t found[$];
    int unsigned old_epoch;
    int unsigned old_bank;

    program_page(ch, 0, 0, 20, 0, 9);
    program_page(ch, 1, 0, 21, 0, 9);

    // the new table goes into the shadow bank before the loop starts
    ladder(offsets, 9, 8'h80, 8'h08);
    load_retry_table(ch, 0, 0, offsets);
    load_retry_table(ch, 1, 0, offsets);
    set_retry_length(ch, 9);

    slot_counts(counts, 10, 16'h1010, 220);
    inject_retry_errors(desc, counts, 8'h70, 2, 8);
    start_log(ch, 0);
    old_epoch = channel_epoch[ch];
    old_bank = ref_model.read_bank[ch];
    submit(desc, e);
    wait_offset_writes(ch, 0, 5);
    commit_channel(ch);
    offset_writes(ch, 0, found);
    check(found.size() == 5, $sformatf("swap case: commit landed after %0d feature writes, expected in step 5",
                                       found.size()));
    note($sformatf("ch %0d: committed epoch %0d during retry step 5", ch, channel_epoch[ch]));
    hit("commit_in_retry_step_5");

    // the old bank is now the shadow bank and busy until the loop ends, so its table cannot change
    reg_expect(ch_reg(ch, CH_STATUS), 32'h1 << CH_STATUS_SHADOW_BUSY, 32'h1 << CH_STATUS_SHADOW_BUSY,
               "CH_STATUS.SHADOW_BUSY in the loop across the commit");
    reg_write(shadow_reg(ch, BANK_RETRY + 20'(4 * 6)), 32'h0000_00EE, RESP_SLVERR);
    wait_done(e, 600_000);
    check(e.retry_steps == 7, $sformatf("swap case: reference model predicts step %0d, expected 7", e.retry_steps));
    check_offset_writes(ch, 0, 0, old_bank, old_epoch, 7, "loop across a commit");
    clear_errors(desc);

    // a loop that starts after the commit uses the new table
    desc = make_desc(OPC_READ, ch, 1, 0, 21, 0, 9);
    slot_counts(counts, 10, 16'h0101, 220);
    inject_retry_errors(desc, counts, 8'h98, 2, 9);
    start_log(ch, 1);
    submit(desc, e);
    wait_done(e, 600_000);
    check(e.retry_steps == 3, $sformatf("new table: reference model predicts step %0d, expected 3", e.retry_steps));
    check_offset_writes(ch, 1, 0, channel_epoch[ch] % 2, channel_epoch[ch], 3, "loop after the commit");
    clear_errors(desc);
  endtask

  // a target-scope retry keeps the CE mate off the bus until the restore
  static task recovery_holds_mate(int unsigned ch);
    int unsigned counts[SLOTS_PER_PAGE];
    pnf_expect read;
    pnf_expect mate_read;
    pnf_expect mate_program;
    pnf_nand_event_t found[$];
    pnf_desc_t desc = make_desc(OPC_READ, ch, 2, 0, 30, 0, 9);
    longint unsigned loop_start;
    longint unsigned loop_end;

    program_page(ch, 2, 0, 30, 0, 9);
    program_page(ch, 2, 1, 31, 0, 9);
    slot_counts(counts, 0, 16'h00F0, 180);
    inject_retry_errors(desc, counts, 8'h40, 0, 8);
    start_log(ch, 2);
    submit(desc, read);
    wait_offset_writes(ch, 2, 1);
    submit(make_desc(OPC_READ, ch, 2, 1, 31, 0, 9), mate_read);
    submit(make_desc(OPC_PROGRAM, ch, 2, 1, 32, 0, 9), mate_program);
    wait_done(read, 600_000);
    wait_done(mate_read, 200_000);
    wait_done(mate_program, 200_000);
    check(read.retry_steps == 4, $sformatf("mate case: reference model predicts step %0d, expected 4", read.retry_steps));
    offset_writes(ch, 2, found);
    if (found.size() >= 2) begin
      loop_start = found[0].at;
      loop_end = found[found.size() - 1].at;
      foreach (tb_top.targets[ch][2].events[i]) begin
        pnf_nand_event_t event_record = tb_top.targets[ch][2].events[i];
        if (event_record.lun == 1 && event_record.cmd inside {8'h30, 8'h10} && event_record.at > loop_start &&
            event_record.at < loop_end) begin
          fail($sformatf("ch %0d ce 2: lun 1 took command %02h at %0d inside the retry loop of lun 0 (%0d to %0d)", ch,
                         event_record.cmd, event_record.at, loop_start, loop_end));
        end
      end
    end else begin
      fail($sformatf("ch %0d ce 2: %0d read-offset writes, the loop did not run", ch, found.size()));
    end
    clear_errors(desc);
  endtask

  // contiguous feature writes of one loop, entries 1 to steps then entry 0, from index first
  static function bit recovery_loop_at(const ref pnf_nand_event_t found[$], input int unsigned first,
                                       input int unsigned ch, input int unsigned bank, input int unsigned index,
                                       input int unsigned steps);
    if (first + steps + 1 > found.size()) return 1'b0;
    for (int k = 0; k <= steps; k++) begin
      if (found[first + k].value[7:0] != ref_model.retry_offset[ch][bank][index][(k == steps) ? 0 : k + 1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // no array read of one lun between the first and the last feature write of the other lun's loop
  static function void recovery_no_reads_inside(int unsigned ch, int unsigned ce, int unsigned lun,
                                                longint unsigned from, longint unsigned to, string what);
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t event_record = tb_top.targets[ch][ce].events[i];
      if (event_record.lun == lun && event_record.cmd inside {8'h30, 8'h10, 8'hD0} && event_record.at > from &&
          event_record.at < to) begin
        fail($sformatf("%s: lun %0d took command %02h at %0d inside the other lun's loop (%0d to %0d)", what, lun,
                       event_record.cmd, event_record.at, from, to));
      end
    end
  endfunction

  // reads on both luns of one CE fail together: one loop runs whole, then the other
  static task recovery_both_luns(int unsigned ch);
    int unsigned counts[SLOTS_PER_PAGE];
    pnf_desc_t descs[2];
    pnf_expect reads[2];
    pnf_nand_event_t found[$];
    int unsigned epoch = channel_epoch[ch];
    int unsigned bank = channel_epoch[ch] % 2;
    string what = $sformatf("ch %0d ce 0: both luns retry", ch);
    int unsigned steps[2];
    int first_lun;

    for (int lun = 0; lun < 2; lun++) begin
      descs[lun] = make_desc(OPC_READ, ch, 0, lun, 72 + lun, 0, 9);
      program_page(ch, 0, lun, 72 + lun, 0, 9);
    end
    slot_counts(counts, 4, 16'h0006, 200);
    inject_retry_errors(descs[0], counts, 8'h20, 0, 8);
    slot_counts(counts, 4, 16'h6000, 200);
    inject_retry_errors(descs[1], counts, 8'h38, 0, 8);
    start_log(ch, 0);
    for (int lun = 0; lun < 2; lun++) submit(descs[lun], reads[lun]);
    for (int lun = 0; lun < 2; lun++) wait_done(reads[lun], 600_000);
    for (int lun = 0; lun < 2; lun++) begin
      steps[lun] = reads[lun].retry_steps;
      check(reads[lun].retry_steps == 2 + lun, $sformatf("%s: reference model predicts step %0d for lun %0d, expected %0d",
                                                         what, reads[lun].retry_steps, lun, 2 + lun));
      check(count_events(ch, 0, 8'h30, lun) == steps[lun] + 1,
            $sformatf("%s: %0d array reads of lun %0d, expected %0d", what, count_events(ch, 0, 8'h30, lun), lun,
                      steps[lun] + 1));
    end

    // either loop may go first, and the other starts after its restore
    offset_writes(ch, 0, found);
    first_lun = -1;
    if (found.size() == steps[0] + steps[1] + 2) begin
      for (int lun = 0; lun < 2; lun++) begin
        if (recovery_loop_at(found, 0, ch, bank, lun, steps[lun]) &&
            recovery_loop_at(found, steps[lun] + 1, ch, bank, 1 - lun, steps[1 - lun])) begin
          first_lun = lun;
        end
      end
    end
    check(first_lun >= 0, $sformatf("%s: %0d feature writes do not form one loop after the other", what, found.size()));
    foreach (found[i]) begin
      check(found[i].epoch == epoch, $sformatf("%s: feature write %0d in epoch %0d, expected %0d", what, i,
                                               found[i].epoch, epoch));
    end
    if (first_lun >= 0) begin
      int unsigned split = steps[first_lun] + 1;
      recovery_no_reads_inside(ch, 0, 1 - first_lun, found[0].at, found[split - 1].at, what);
      recovery_no_reads_inside(ch, 0, first_lun, found[split].at, found[found.size() - 1].at, what);
      hit("retry_both_luns_of_ce");
      for (int lun = 0; lun < 2; lun++) hit($sformatf("retry_steps_%0d", steps[lun]));
    end
    tb_top.targets[ch][0].log_events = 1'b0;
    foreach (descs[lun]) clear_errors(descs[lun]);
  endtask

  // a read suspends an erase and then needs retries: the erase is resumed and finished first
  static task recovery_parked_erase(int unsigned ch);
    int unsigned counts[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_READ, ch, 1, 0, 71, 0, 9);
    pnf_expect erase;
    pnf_expect read;
    pnf_nand_event_t found[$];
    int unsigned epoch = channel_epoch[ch];
    int unsigned suspends = tb_top.targets[ch][1].lun[0].suspend_commands;
    int unsigned resumes = tb_top.targets[ch][1].lun[0].resume_commands;
    string what = $sformatf("ch %0d ce 1: retry with a parked erase", ch);

    program_page(ch, 1, 0, 71, 0, 9);
    slot_counts(counts, 4, 16'h0180, 200);
    inject_retry_errors(desc, counts, 8'h20, 0, 8);
    start_log(ch, 1);
    tb_top.phy_times[ch].t_bers = 40_000;
    submit(make_desc(OPC_ERASE, ch, 1, 0, 70), erase);
    wait_lun_kind(ch, 1, 0, KIND_ERASE);
    submit(desc, read);
    wait_offset_writes(ch, 1, 1, 400_000);
    check(tb_top.targets[ch][1].lun[0].suspend_commands == suspends + 1 &&
          tb_top.targets[ch][1].lun[0].resume_commands == resumes + 1 && !tb_top.targets[ch][1].lun[0].suspended,
          $sformatf("%s: %0d suspends and %0d resumes before the first feature write, erase %s, expected one each and the erase resumed",
                    what, tb_top.targets[ch][1].lun[0].suspend_commands - suspends,
                    tb_top.targets[ch][1].lun[0].resume_commands - resumes,
                    tb_top.targets[ch][1].lun[0].suspended ? "parked" : "not parked"));
    wait_done(erase, 200_000);
    wait_done(read, 400_000);
    check(erase.got_status == ST_SUCCESS && read.retry_steps == 2,
          $sformatf("%s: erase %s, reference model predicts step %0d, expected SUCCESS and 2", what,
                    status_name(erase.got_status), read.retry_steps));
    check(erase.completed_cycle < read.completed_cycle,
          $sformatf("%s: the read completed before the erase it had suspended", what));
    check_offset_writes(ch, 1, 0, read.retry_bank, epoch, read.retry_steps, what);
    hit("retry_with_parked_erase");
    hit($sformatf("retry_steps_%0d", read.retry_steps));
    tb_top.phy_times[ch].t_bers = 3000;
    tb_top.targets[ch][1].log_events = 1'b0;
    clear_errors(desc);
  endtask

  // suspend and resume programs in the free range of both banks, beside the reset contents' retry
  // programs and pair code
  static task recovery_setup_suspend(int unsigned ch);
    bit [7:0] offsets[$];
    load_suspend_programs(ch);
    read_epochs();
    for (int pass = 0; pass < 2; pass++) begin
      for (int ce = 0; ce < 2; ce++) begin
        for (int lun = 0; lun < 2; lun++) begin
          ladder(offsets, 9, (ce == 0 && lun == 1) ? 8'h08 : 8'h00);
          load_retry_table(ch, ce, lun, offsets);
        end
      end
      set_retry_length(ch, 9);
      if (pass == 0) commit_channel(ch);
    end
    recovery_reset_programs(ch);
  endtask

  static int unsigned recovery_entries [3] = '{EP_RETRY_READ_NUM, 9, EP_RETRY_RESTORE_NUM};

  // the loops run the retry read, the restore and the pairing entry of the reset contents
  static task recovery_reset_programs(int unsigned ch);
    foreach (recovery_entries[i]) begin
      int unsigned ep = recovery_entries[i];
      reg_expect(active_reg(ch, BANK_ENTRY + 20'(4 * ep)), reset_entry(ep), '1,
                 $sformatf("ch %0d active ENTRY[%0d]", ch, ep));
    end
  endtask

  static task test_recovery();
    bit [7:0] offsets[$];
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    read_epochs();
    tb_top.phy_times[2].t_r = 3000;

    for (int ch = 0; ch < 3; ch++) begin
      for (int ce = 0; ce < 3; ce++) begin
        no_suspension(ch, ce);
        for (int lun = 0; lun < 2; lun++) begin
          ladder(offsets, 9);
          load_retry_table(ch, ce, lun, offsets);
        end
      end
      set_retry_length(ch, ch == 1 ? 9 : 7);
      commit_channel(ch);
      recovery_reset_programs(ch);
    end
    recovery_setup_suspend(3);

    fork
      recovery_steps(0);
      recovery_swap(1);
      recovery_holds_mate(2);
      begin
        recovery_both_luns(3);
        recovery_parked_erase(3);
      end
    join
    wait_quiet(200_000);
    check_error_counts();

    // the failed mark's clear leaves the count, and LUN_STATUS takes no write
    reg_write(lun_reg(0, 1, 1, LUN_CLEAR), 32'h1);
    reg_write(lun_reg(0, 1, 1, LUN_STATUS), 32'h0, RESP_SLVERR);
    reg_expect(lun_reg(0, 1, 1, LUN_STATUS), 32'h1, 32'h0001_FFFF, "LUN_STATUS of ch 0 ce 1 lun 1 after LUN_CLEAR");
    check_ring_idle();
  endtask

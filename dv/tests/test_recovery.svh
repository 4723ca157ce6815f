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
    program_page(ch, ce, lun, block, page, t_level, scramble);
    inject_retry_errors(desc, counts, right, floor_count, step_count);
    start_log(ch, ce);
    epoch = channel_epoch[ch];
    submit(desc, e);
    wait_done(e, 600_000);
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

  static task test_recovery();
    bit [7:0] offsets[$];
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    read_epochs();
    tb_top.phy_times[2].t_r = 3000;

    for (int ch = 0; ch < 3; ch++) begin
      load_retry_program(ch);
      for (int ce = 0; ce < 3; ce++) begin
        no_suspension(ch, ce);
        for (int lun = 0; lun < 2; lun++) begin
          ladder(offsets, 9);
          load_retry_table(ch, ce, lun, offsets);
        end
      end
      set_retry_length(ch, ch == 1 ? 9 : 7);
      commit_channel(ch);
      // the next commit of channel 1 needs the retry program in the other bank too
      if (ch == 1) load_retry_program(ch);
    end

    fork
      recovery_steps(0);
      recovery_swap(1);
      recovery_holds_mate(2);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

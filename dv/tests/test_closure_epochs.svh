  localparam int unsigned CLOSURE_MATE_RETRY_PC = 41;
  localparam int unsigned CLOSURE_FEATURE_PC = 52;
  localparam longint unsigned CLOSURE_FEATURE_BUSY = 3000;
  localparam bit [7:0] CLOSURE_FEATURE_ADDR = 8'h10;

  typedef int unsigned closure_delays_t[$];

  static int unsigned closure_bank_a [NUM_CH];

  // suspend programs in both banks, and a LUN-scope retry program in the pair code with pairing off
  static task closure_mate_setup(int unsigned ch);
    bit [7:0] offsets[$];
    load_suspend_programs(ch);
    read_epochs();
    for (int pass = 0; pass < 2; pass++) begin
      owed_retry_program(ch, CLOSURE_MATE_RETRY_PC, 1'b0);
      reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * 9)), 32'h0);
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, 7);
        load_retry_table(ch, 0, lun, offsets);
      end
      set_retry_length(ch, 7);
      if (pass == 0) commit_channel(ch);
    end
  endtask

  // CR-4: lun 1 of CE 0 ends a LUN-scope retry loop while lun 0's erase is suspended for a read.
  // The restore holds lun 1 alone, so the read's 00h must still come within the suspend limit. The
  // read is rung 500 to 1,300 clocks after the loop's last array read, so that its suspend busy time
  // ends inside the restore's.
  static task closure_mate_restore(int unsigned ch, closure_delays_t delays);
    pnf_nand_lun die = tb_top.targets[ch][0].lun[0];
    int unsigned overlapping = 0;
    longint unsigned worst = 0;
    set_lun_limits(ch, 0, 0, 3, 1);
    tb_top.phy_times[ch].t_feat = CLOSURE_FEATURE_BUSY;
    foreach (delays[r]) begin
      int unsigned counts[SLOTS_PER_PAGE];
      pnf_desc_t desc = make_desc(OPC_READ, ch, 0, 1, 30 + r, 0, 9);
      pnf_expect loop_read;
      pnf_expect erase_entry;
      pnf_expect read;
      pnf_nand_event_t found[$];
      lun_watch w;
      longint unsigned latency;
      longint unsigned start;
      string what = $sformatf("ch %0d mate restore round %0d (read %0d clocks after the step 2 array read)", ch, r,
                              delays[r]);

      program_page(ch, 0, 1, 30 + r, 0, 9);
      program_page(ch, 0, 0, 10, r, 9);
      slot_counts(counts, 4, 16'h0180, 200);
      inject_retry_errors(desc, counts, 8'h20, 0, 8);
      start_log(ch, 0);
      submit(desc, loop_read);
      wait_offset_writes(ch, 0, 1, 200_000);
      tb_top.phy_times[ch].t_bers = 15_000;
      submit(make_desc(OPC_ERASE, ch, 0, 0, 100 + r), erase_entry);
      wait_lun_kind(ch, 0, 0, KIND_ERASE);
      start = tb_top.cycle;
      while (count_events(ch, 0, 8'h30, 1) < 3 && tb_top.cycle - start < 200_000) clocks(1);
      clocks(delays[r]);
      start_watch(ch, 0, 0, w);
      submit(make_desc(OPC_READ, ch, 0, 0, 10, r, 9), read);
      wait_done(read, 200_000);
      wait_done(loop_read, 200_000);
      wait_done(erase_entry, 200_000);
      w.stop = 1'b1;
      clear_errors(desc);

      check(loop_read.retry_steps == 2, $sformatf("%s: reference model predicts step %0d, the case was built for 2", what,
                                                  loop_read.retry_steps));
      check_offset_writes(ch, 0, 1, loop_read.retry_bank, channel_epoch[ch], 2, what);
      offset_writes(ch, 0, found);
      if (w.suspensions != 1) begin
        fail($sformatf("%s: %0d suspensions took effect, expected 1", what, w.suspensions));
        continue;
      end
      latency = die.read_started_at - die.suspend_ready_at;
      if (latency > worst) worst = latency;
      check(die.read_started_at > die.suspend_ready_at && latency < SUSPEND_LATENCY_LIMIT,
            $sformatf("%s: 00h %0d clocks after the suspend busy ended", what, latency));
      if (found.size() == 3) begin
        longint unsigned restore_at = found[2].at;
        bit overlap = die.suspend_ready_at < restore_at + CLOSURE_FEATURE_BUSY && die.read_started_at > restore_at;
        if (overlap) overlapping++;
        note($sformatf("%s: restore busy %0d to %0d, suspend busy ended at %0d, 00h at %0d, latency %0d", what,
                       restore_at, restore_at + CLOSURE_FEATURE_BUSY, die.suspend_ready_at, die.read_started_at,
                       latency));
      end
    end
    note($sformatf("ch %0d: worst suspend latency %0d clocks beside a restore, %0d of %0d rounds overlapped it", ch, worst,
                   overlapping, delays.size()));
    check(overlapping != 0, $sformatf("ch %0d: no round put the suspend inside the CE mate's restore", ch));
    hit("cr4_suspend_beside_restore");
    tb_top.phy_times[ch].t_feat = 200;
    tb_top.phy_times[ch].t_bers = 3000;
  endtask

  // Bank B differs from bank A in one point per kind of round and is committed: no suspend entries
  // (kind 0), a target-scope EP_READ (kind 1) or a LUN-scope feature program, D5h with the operand
  // (kind 2). Bank A keeps the reset contents and gets the suspend programs.
  static task closure_bank_setup(int unsigned ch, int unsigned kind);
    case (kind)
      0: ;
      1: reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * 0)), 32'h8000_0100);
      default: begin
        reg_write(shadow_reg(ch, BANK_SEQ + 20'(4 * CLOSURE_FEATURE_PC)), mi(7, {9'd0, 1'b1, 2'd0, 8'h00, 8'hD5}));
        reg_write(shadow_reg(ch, BANK_SEQ + 20'(4 * (CLOSURE_FEATURE_PC + 1))), mi(5, 28'd4));
        reg_write(shadow_reg(ch, BANK_SEQ + 20'(4 * (CLOSURE_FEATURE_PC + 2))), mi(0, 0));
        reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * 11)), 32'h8000_0000 | CLOSURE_FEATURE_PC);
      end
    endcase
    commit_channel(ch);
    closure_bank_a[ch] = (channel_epoch[ch] + 1) % 2;
    for (int i = 0; i < 8; i++) reg_write(shadow_reg(ch, BANK_SEQ + 20'(4 * (SUSPEND_PC + i))), suspend_mi(i));
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * EP_SUSPEND)), 32'h8000_0000 | SUSPEND_PC);
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * EP_RESUME)), 32'h8000_0000 | RESUME_PC);
  endtask

  static function closure_delays_t closure_delays(int unsigned first, int unsigned step, int unsigned count);
    closure_delays_t delays;
    for (int unsigned i = 0; i < count; i++) delays.push_back(first + i * step);
    return delays;
  endfunction

  // first logged array or feature command of a lun since the log started
  static function int closure_event(int unsigned ch, int unsigned ce, int lun, bit [7:0] cmd_a, bit [7:0] cmd_b);
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t event_record = tb_top.targets[ch][ce].events[i];
      if (event_record.cmd inside {cmd_a, cmd_b} && (lun < 0 || event_record.lun == lun || event_record.lun == -1)) return i;
    end
    return -1;
  endfunction

  // CR-5: lun 0 of CE 0 erases, and a command is rung with a commit following it by a swept
  // number of clocks. Kind 0 is a read of lun 0, which suspends the erase only if the erase's own
  // bank has suspend entries. Kind 1 is a read of lun 1, which may pass the erase only in a LUN-scope
  // epoch. Kind 2 is a SET_FEATURE of lun 1, EFh on the CE in bank A and D5h on lun 1 in bank B.
  static task closure_epoch_rounds(int unsigned ch, int unsigned kind, closure_delays_t delays);
    pnf_nand_lun die = tb_top.targets[ch][0].lun[0];
    int unsigned before_bus = 0;
    int unsigned outcomes [2] = '{0, 0};
    set_lun_limits(ch, 0, 0, 3, 1);
    foreach (delays[r]) begin
      pnf_expect erase_entry;
      pnf_expect e;
      pnf_desc_t desc;
      lun_watch w;
      int unsigned erase_epoch = channel_epoch[ch];
      bit erase_in_a = erase_epoch % 2 == closure_bank_a[ch];
      int unsigned suspends = die.suspend_commands;
      int unsigned resumes = die.resume_commands;
      int from;
      int first_cycle;
      int found;
      longint unsigned committed_at;
      longint unsigned erase_end;
      string what = $sformatf("ch %0d epoch round %0d kind %0d (commit %0d clocks after the doorbell)", ch, r, kind,
                              delays[r]);

      if (kind != 2) program_page(ch, 0, kind, 10 + kind, r, 9);
      start_log(ch, 0);
      tb_top.phy_times[ch].t_bers = (kind == 0) ? 9000 : 6000;
      submit(make_desc(OPC_ERASE, ch, 0, 0, 100 + r), erase_entry);
      wait_lun_kind(ch, 0, 0, KIND_ERASE);
      clocks(kind == 0 ? 1500 : 800);
      start_watch(ch, 0, 0, w);
      from = closure_logs[ch].cycles.size();
      if (kind == 2) begin
        desc = make_desc(OPC_SET_FEATURE, ch, 0, 1);
        desc.feat_addr = CLOSURE_FEATURE_ADDR;
        desc.feat_param = $urandom();
      end else begin
        desc = make_desc(OPC_READ, ch, 0, kind, 10 + kind, r, 9);
      end
      submit(desc, e, null, 0, 1'b0);
      fork
        doorbell();
      join_none
      clocks(delays[r]);
      commit_channel(ch);
      committed_at = model_now(ch);
      wait_done(e, 200_000);
      wait_done(erase_entry, 200_000);
      w.stop = 1'b1;
      erase_end = w.op_ends.size() != 0 ? w.op_ends[0] : 0;
      check(w.op_ends.size() == 1, $sformatf("%s: the erase ended %0d times", what, w.op_ends.size()));

      first_cycle = -1;
      for (int i = from; i < closure_logs[ch].cycles.size() && first_cycle < 0; i++) begin
        bus_cycle_t c = closure_logs[ch].cycles[i];
        if (c.ce == 0 && c.kind == CYC_CMD && c.value inside {8'h00, SUSPEND_CMD, 8'hEF, 8'hD5}) first_cycle = i;
      end
      if (first_cycle >= 0 && closure_logs[ch].cycles[first_cycle].at > committed_at) before_bus++;

      case (kind)
        0: begin
          found = closure_event(ch, 0, 0, 8'h30, 8'h30);
          if (erase_in_a) begin
            outcomes[0]++;
            check(w.suspensions == 1 && die.suspend_commands - suspends == 1 && die.resume_commands - resumes == 1,
                  $sformatf("%s: %0d suspensions, %0d suspend and %0d resume commands for an erase of epoch %0d, expected one each",
                            what, w.suspensions, die.suspend_commands - suspends, die.resume_commands - resumes,
                            erase_epoch));
          end else begin
            outcomes[1]++;
            check(die.suspend_commands == suspends && w.suspensions == 0,
                  $sformatf("%s: %0d suspend commands for an erase of epoch %0d, whose bank has no suspend entry", what,
                            die.suspend_commands - suspends, erase_epoch));
            check(found >= 0 && tb_top.targets[ch][0].events[found].at > erase_end,
                  $sformatf("%s: the read reached the array before the erase ended at %0d", what, erase_end));
          end
        end
        1: begin
          found = closure_event(ch, 0, 1, 8'h30, 8'h30);
          check(found >= 0, $sformatf("%s: no array read of lun 1", what));
          if (found >= 0) begin
            pnf_nand_event_t read_event = tb_top.targets[ch][0].events[found];
            bit target = read_event.epoch % 2 != closure_bank_a[ch];
            outcomes[target]++;
            if (target) begin
              check(read_event.at > erase_end,
                    $sformatf("%s: the read ran in epoch %0d, whose EP_READ has target scope, while lun 0 erased (30h at %0d, erase end %0d)",
                              what, read_event.epoch, read_event.at, erase_end));
            end
          end
        end
        default: begin
          found = closure_event(ch, 0, 1, 8'hEF, 8'hD5);
          check(found >= 0, $sformatf("%s: no feature write on the CE", what));
          if (found >= 0) begin
            pnf_nand_event_t feature_event = tb_top.targets[ch][0].events[found];
            bit in_a = feature_event.epoch % 2 == closure_bank_a[ch];
            outcomes[!in_a]++;
            check(feature_event.cmd == (in_a ? 8'hEF : 8'hD5) && feature_event.feature_addr == CLOSURE_FEATURE_ADDR &&
                  feature_event.value == desc.feat_param,
                  $sformatf("%s: %02hh of feature %02h = %08h in epoch %0d, expected %02hh of feature %02h = %08h", what,
                            feature_event.cmd, feature_event.feature_addr, feature_event.value, feature_event.epoch,
                            in_a ? 8'hEF : 8'hD5, CLOSURE_FEATURE_ADDR, desc.feat_param));
            if (in_a) begin
              check(feature_event.at > erase_end,
                    $sformatf("%s: a target-scope EFh went out while lun 0 erased (at %0d, erase end %0d)", what,
                              feature_event.at, erase_end));
            end
          end
        end
      endcase
      tb_top.targets[ch][0].log_events = 1'b0;
    end
    note($sformatf("ch %0d kind %0d: commit before the command's first bus cycle in %0d of %0d rounds, outcomes %0d and %0d",
                   ch, kind, before_bus, delays.size(), outcomes[0], outcomes[1]));
    check(before_bus * 2 >= delays.size(),
          $sformatf("ch %0d kind %0d: the commit came before the first bus cycle in only %0d of %0d rounds", ch, kind,
                    before_bus, delays.size()));
    hit($sformatf("cr5_epoch_kind_%0d", kind));
    tb_top.phy_times[ch].t_bers = 3000;
  endtask

  static task test_closure_epochs();
    int unsigned mate_delay = 500;
    void'($value$plusargs("MATE_DELAY=%d", mate_delay));
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    read_epochs();
    for (int ch = 0; ch < 2; ch++) closure_mate_setup(ch);
    for (int ch = 2; ch < NUM_CH; ch++) closure_bank_setup(ch, (ch - 2) / 2);
    for (int ch = 0; ch < NUM_CH; ch++) closure_start_log(ch);

    // the completion poller is a child of this process, so wait fork runs in a block of its own
    fork
      begin
        fork
          closure_mate_restore(0, closure_delays(mate_delay, 400, 3));
          closure_mate_restore(1, closure_delays(mate_delay + 200, 400, 2));
        join_none
        for (int ch = 2; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            closure_epoch_rounds(channel, (channel - 2) / 2, closure_delays(40 * (channel % 2), 80, 6));
          join_none
        end
        wait fork;
      end
    join
    foreach (closure_logs[ch]) closure_logs[ch].stop = 1'b1;
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

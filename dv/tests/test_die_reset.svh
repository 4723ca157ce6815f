  static function int first_event_after(int unsigned ch, int unsigned ce, longint unsigned at, bit [7:0] cmd);
    foreach (tb_top.targets[ch][ce].events[i]) begin
      if (tb_top.targets[ch][ce].events[i].at > at && tb_top.targets[ch][ce].events[i].cmd == cmd) return i;
    end
    return -1;
  endfunction

  // FFh to lun 0 mid-program, lun 1 of the CE programming too, reads queued behind
  static task reset_mid_program(int unsigned ch, int unsigned ce);
    pnf_expect programs[2];
    pnf_expect reads[$];
    pnf_expect reset;
    pnf_expect e;
    int reset_event;

    for (int page = 0; page < 3; page++) program_page(ch, ce, 0, 1, page, 9, page == 1);
    program_page(ch, ce, 1, 2, 0, 9);
    tb_top.phy_times[ch].t_prog = 40_000;
    start_log(ch, ce);

    fork
      bystander_traffic(ch, (ce + 1) % NUM_CE, 4);
      begin
        submit(make_desc(OPC_PROGRAM, ch, ce, 0, 5, 0, 9), programs[0]);
        submit(make_desc(OPC_PROGRAM, ch, ce, 1, 6, 0, 9), programs[1]);
        wait_lun_kind(ch, ce, 0, KIND_PROGRAM);
        wait_lun_kind(ch, ce, 1, KIND_PROGRAM);
        for (int page = 0; page < 3; page++) begin
          submit(make_desc(OPC_READ, ch, ce, 0, 1, page, 9, page == 1), e);
          reads.push_back(e);
        end
        submit(make_desc(OPC_READ, ch, ce, 0, 5, 0, 9), e);
        reads.push_back(e);
        submit(make_desc(OPC_READ, ch, ce, 1, 2, 0, 9), e);
        reads.push_back(e);
        only(programs[0], ST_ABORTED_BY_RESET);
        only(programs[1], ST_ABORTED_BY_RESET);
        submit(make_desc(OPC_RESET_LUN, ch, ce, 0), reset);
        hit("reset_with_both_luns_programming");
        wait_done(reset, 200_000);
        foreach (reads[i]) wait_done(reads[i], 400_000);
        wait_done(programs[0], 10_000);
        wait_done(programs[1], 10_000);
      end
    join
    check(!tb_top.targets[ch][ce].page_written(0, row_of(0, 5, 0)),
          $sformatf("ch %0d ce %0d: the program stopped by FFh was completed in the array", ch, ce));
    check(!tb_top.targets[ch][ce].page_written(1, row_of(1, 6, 0)),
          $sformatf("ch %0d ce %0d: the CE mate's program stopped by FFh was completed in the array", ch, ce));

    // the queued reads go out after the reset
    reset_event = first_event_after(ch, ce, 0, 8'hFF);
    check(reset_event >= 0, $sformatf("ch %0d ce %0d: no FFh on the bus", ch, ce));
    if (reset_event >= 0) begin
      // the read behind the stopped program finds its page erased, and an erased page may fail to decode
      // at every retry step
      int unsigned retry_length = ref_model.bank_retry_len[ch][channel_epoch[ch] % 2];
      int unsigned array_reads = count_events(ch, ce, 8'h30);
      check(array_reads >= reads.size() && array_reads <= reads.size() + retry_length,
            $sformatf("ch %0d ce %0d: %0d array reads, expected %0d to %0d", ch, ce, array_reads, reads.size(),
                      reads.size() + retry_length));
      foreach (tb_top.targets[ch][ce].events[i]) begin
        if (tb_top.targets[ch][ce].events[i].cmd == 8'h30 && i < reset_event) begin
          fail($sformatf("ch %0d ce %0d: a queued read reached the array before the reset", ch, ce));
        end
      end
    end
    tb_top.phy_times[ch].t_prog = 2000;
  endtask

  // RESET_LUN while a read is in its data-out
  static task reset_in_data_out(int unsigned ch, int unsigned ce);
    pnf_expect read;
    pnf_expect queued;
    pnf_expect reset;
    longint unsigned beats;
    program_page(ch, ce, 0, 3, 0, 9);
    program_page(ch, ce, 0, 3, 1, 9);
    beats = tb_top.data_beats[ch];
    submit(make_desc(OPC_READ, ch, ce, 0, 3, 0, 9), read);
    submit(make_desc(OPC_READ, ch, ce, 0, 3, 1, 9), queued);
    wait_data_beats(ch, beats, 1000);
    only(read, ST_ABORTED_BY_RESET);
    submit(make_desc(OPC_RESET_LUN, ch, ce, 1), reset);
    hit("reset_in_data_out");
    wait_done(reset, 200_000);
    wait_done(read, 200_000);
    wait_done(queued, 200_000);

    // the stopped data-out moves part of its page, the queued read a whole one
    check(tb_top.data_beats[ch] - beats >= PAGE_BEATS + 1000 && tb_top.data_beats[ch] - beats < 2 * PAGE_BEATS,
          $sformatf("ch %0d: %0d data beats for the stopped read and the queued one, expected %0d to %0d", ch,
                    tb_top.data_beats[ch] - beats, PAGE_BEATS + 1000, 2 * PAGE_BEATS - 1));
  endtask

  // a program that never finishes times out; the automatic reset also stops the CE mate
  static task reset_after_timeout(int unsigned ch, int unsigned ce);
    pnf_expect stuck;
    pnf_expect mate;
    pnf_expect queued;
    program_page(ch, ce, 0, 7, 0, 9);
    tb_top.phy_times[ch].t_prog = 20_000;
    tb_top.targets[ch][ce].hang_next(0, KIND_PROGRAM);
    start_log(ch, ce);
    submit(make_desc(OPC_PROGRAM, ch, ce, 0, 8, 0, 9), stuck);
    only(stuck, ST_TIMEOUT);
    wait_lun_kind(ch, ce, 0, KIND_PROGRAM);
    clocks(12_000);
    submit(make_desc(OPC_PROGRAM, ch, ce, 1, 9, 0, 9), mate);
    only(mate, ST_ABORTED_BY_RESET);
    submit(make_desc(OPC_READ, ch, ce, 0, 7, 0, 9), queued);
    hit("reset_after_timeout");
    wait_done(stuck, 200_000);
    wait_done(mate, 200_000);
    wait_done(queued, 200_000);
    check(count_events(ch, ce, 8'hFF) == 1, $sformatf("ch %0d ce %0d: %0d FFh after the timeout, expected 1", ch, ce,
                                                      count_events(ch, ce, 8'hFF)));
    tb_top.phy_times[ch].t_prog = 2000;
  endtask

  // a die reset lands between two retry steps of a read
  static task reset_between_steps(int unsigned ch, int unsigned ce);
    int unsigned counts[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_READ, ch, ce, 0, 12, 0, 9);
    pnf_expect read;
    pnf_expect reset;
    pnf_expect after[2];
    pnf_nand_event_t found[$];
    longint unsigned beats;
    int reset_event;
    int unsigned epoch = channel_epoch[ch];

    program_page(ch, ce, 0, 12, 0, 9);
    program_page(ch, ce, 0, 12, 1, 9);
    program_page(ch, ce, 1, 13, 0, 9);
    foreach (counts[k]) counts[k] = 300;
    inject_retry_errors(desc, counts, 8'h60, 0, 8);
    start_log(ch, ce);
    beats = tb_top.data_beats[ch];
    submit(desc, read);
    only(read, ST_ABORTED_BY_RESET);

    // submit when the second retry step's data-out has ended, while its slots decode
    wait_data_beats(ch, beats, 3 * PAGE_BEATS);
    submit(make_desc(OPC_RESET_LUN, ch, ce, 0), reset);
    submit(make_desc(OPC_READ, ch, ce, 0, 12, 1, 9), after[0]);
    submit(make_desc(OPC_READ, ch, ce, 1, 13, 0, 9), after[1]);
    wait_done(reset, 200_000);
    wait_done(read, 400_000);
    clear_errors(desc);
    wait_done(after[0], 400_000);
    wait_done(after[1], 400_000);

    offset_writes(ch, ce, found);
    reset_event = first_event_after(ch, ce, 0, 8'hFF);
    check(reset_event >= 0, $sformatf("ch %0d ce %0d: no FFh on the bus", ch, ce));
    if (reset_event >= 0) begin
      longint unsigned reset_at = tb_top.targets[ch][ce].events[reset_event].at;
      int restore = -1;
      int next_read = first_event_after(ch, ce, reset_at, 8'h30);
      foreach (found[i]) if (found[i].at > reset_at && restore < 0) restore = i;
      if (found.size() > 2 && found[2].at < reset_at) hit("reset_landed_in_step_3");
      else hit("reset_landed_between_steps");
      check(restore >= 0 && found[restore].value[7:0] == ref_model.retry_offset[ch][epoch % 2][2 * ce][0] &&
            found[restore].epoch == epoch,
            $sformatf("ch %0d ce %0d: no write of retry entry 0 in epoch %0d after the reset", ch, ce, epoch));
      if (restore >= 0 && next_read >= 0) begin
        check(found[restore].at < tb_top.targets[ch][ce].events[next_read].at,
              $sformatf("ch %0d ce %0d: a read went out after the reset before retry entry 0 was restored", ch, ce));
      end
    end
  endtask

  // a die reset submitted while the restore of entry 0 is busy, after the loop has decoded at step 1: the
  // reset enters only once the restore has ended, finds the read final and writes no entry 0 of its own
  static task reset_in_restore(int unsigned ch, int unsigned ce);
    longint unsigned feature_busy = 6000;
    int unsigned counts[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_READ, ch, ce, 0, 14, 0, 9);
    pnf_expect read;
    pnf_expect reset;
    pnf_expect after;
    pnf_nand_event_t found[$];
    int reset_event;
    int unsigned epoch = channel_epoch[ch];

    program_page(ch, ce, 0, 14, 0, 9);
    program_page(ch, ce, 0, 14, 1, 9);
    foreach (counts[k]) counts[k] = 300;
    inject_retry_errors(desc, counts, 8'h10, 0, 8);
    tb_top.phy_times[ch].t_feat = feature_busy;
    start_log(ch, ce);
    submit(desc, read);

    // the second feature write is the restore
    wait_offset_writes(ch, ce, 2);
    submit(make_desc(OPC_RESET_LUN, ch, ce, 0), reset);
    submit(make_desc(OPC_READ, ch, ce, 0, 14, 1, 9), after);
    wait_done(reset, 200_000);
    wait_done(read, 400_000);
    wait_done(after, 400_000);
    tb_top.phy_times[ch].t_feat = 200;
    clear_errors(desc);

    offset_writes(ch, ce, found);
    reset_event = first_event_after(ch, ce, 0, 8'hFF);
    check(reset_event >= 0 && found.size() >= 2, $sformatf("ch %0d ce %0d: no FFh or no restore on the bus", ch, ce));
    if (reset_event >= 0 && found.size() >= 2) begin
      longint unsigned reset_at = tb_top.targets[ch][ce].events[reset_event].at;
      int restore = -1;
      int next_read = first_event_after(ch, ce, reset_at, 8'h30);
      check(reset_at > found[1].at + feature_busy,
            $sformatf("ch %0d ce %0d: FFh at %0d, while the restore written at %0d was busy", ch, ce, reset_at,
                      found[1].at));
      hit("reset_in_restore");
      foreach (found[i]) if (found[i].at > reset_at && restore < 0) restore = i;
      check(restore < 0, $sformatf("ch %0d ce %0d: a write of retry entry 0 after the reset", ch, ce));
      check(next_read >= 0 && found[1].value[7:0] == ref_model.retry_offset[ch][epoch % 2][2 * ce][0] &&
            found[1].at < tb_top.targets[ch][ce].events[next_read].at,
            $sformatf("ch %0d ce %0d: the read after the reset reached the array before retry entry 0 was restored", ch,
                      ce));
    end
  endtask

  static task test_die_reset();
    bit [7:0] offsets[$];
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    read_epochs();
    for (int ch = 4; ch < 8; ch++) begin
      load_retry_program(ch);
      for (int ce = 0; ce < 4; ce++) begin
        no_suspension(ch, ce);
        for (int lun = 0; lun < 2; lun++) begin
          ladder(offsets, 7);
          load_retry_table(ch, ce, lun, offsets);
        end
      end
      set_retry_length(ch, 7);
      if (ch == 6) reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * 1)), 30_000);
      commit_channel(ch);
    end

    fork
      reset_mid_program(4, 1);
      begin
        reset_in_data_out(5, 0);
        reset_in_restore(5, 3);
      end
      reset_after_timeout(6, 3);
      reset_between_steps(7, 2);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

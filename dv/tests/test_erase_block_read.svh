  localparam longint unsigned ERASE_BLOCK_READ_TBERS = 40_000;
  localparam int unsigned ERASE_BLOCK_READ_ALONE = 6000;

  // the nand read of one row that the lun watch recorded, or -1
  static function int read_of_row(lun_watch w, int unsigned row);
    foreach (w.reads[i]) if (w.reads[i].row == row) return i;
    return -1;
  endfunction

  // slots of a read's host buffer that hold the given page's data
  static function int unsigned slots_matching(pnf_expect e, pnf_ref_page page);
    int unsigned count = 0;
    longint unsigned buffer = e.segments[0].addr;
    for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
      bit same = 1'b1;
      for (int unsigned b = 0; b < SLOT_DATA_BYTES && same; b++) begin
        if (host_mem.read_byte(buffer + k * SLOT_DATA_BYTES + b) != page.data[k * SLOT_DATA_BYTES + b]) same = 1'b0;
      end
      if (same) count++;
    end
    return count;
  endfunction

  // A read of the block being erased waits for the erase, while a read of another block
  // suspends it.
  static task erase_block_read_case(int unsigned ch, int unsigned ce, int unsigned lun);
    int unsigned erased_block = 40;
    int unsigned other_block = 41;
    int unsigned erased_row = row_of(lun, erased_block, 0);
    int unsigned other_row = row_of(lun, other_block, 0);
    string what = $sformatf("ch %0d ce %0d lun %0d", ch, ce, lun);
    pnf_nand_lun die = tb_top.targets[ch][ce].lun[lun];
    pnf_ref_page programmed = new();
    pnf_expect erase_entry;
    pnf_expect blocked;
    pnf_expect passing;
    pnf_expect e;
    lun_watch w;
    bus_log log = new();
    int unsigned suspends_before;
    int unsigned resumes_before;
    longint unsigned passing_sent;
    int blocked_read;
    int passing_read;
    int first_read = -1;
    int status_reads = 0;
    int suspends = 0;
    int suspends_early = 0;

    programmed.randomize_contents();
    submit(make_desc(OPC_PROGRAM, ch, ce, lun, erased_block, 0, 9), e, programmed);
    wait_done(e);
    program_known(ch, ce, lun, other_block, 0);
    tb_top.phy_times[ch].t_bers = ERASE_BLOCK_READ_TBERS;
    suspends_before = die.suspend_commands;
    resumes_before = die.resume_commands;
    start_watch(ch, ce, lun, w);
    start_log(ch, ce);
    log.ch = ch;
    fork
      watch_bus(log);
    join_none

    submit(make_desc(OPC_ERASE, ch, ce, lun, erased_block), erase_entry);
    wait_kind(ch, ce, lun, KIND_ERASE);
    clocks(2000);

    // the read of the erased block alone must not suspend the erase
    submit(make_desc(OPC_READ, ch, ce, lun, erased_block, 0, 9), blocked);
    clocks(ERASE_BLOCK_READ_ALONE);
    check(die.suspend_commands == suspends_before && !die.suspended,
          $sformatf("%s: the read of the block being erased sent %0d suspends", what,
                    die.suspend_commands - suspends_before));
    check(!blocked.completed && w.reads.size() == 0,
          $sformatf("%s: the read of the block being erased ran while the erase was busy", what));

    // a read of another block beside it must
    passing_sent = model_now(ch);
    submit(make_desc(OPC_READ, ch, ce, lun, other_block, 0, 9), passing);
    wait_done(passing, 200_000);
    wait_done(blocked, 200_000);
    wait_done(erase_entry, 200_000);
    clocks(50);
    w.stop = 1'b1;
    log.stop = 1'b1;

    // suspension
    foreach (log.cycles[i]) begin
      if (is_cycle(log, i, CYC_CMD, ce) && log.cycles[i].value == SUSPEND_CMD) begin
        suspends++;
        if (log.cycles[i].at < passing_sent) suspends_early++;
      end
    end
    check(suspends == 1 && suspends_early == 0,
          $sformatf("%s: %0d 61h on the bus, %0d of them before the read of the other block, expected one after it",
                    what, suspends, suspends_early));
    check(die.suspend_commands - suspends_before == 1 && die.resume_commands - resumes_before == 1,
          $sformatf("%s: %0d suspend and %0d resume commands reached the lun, expected one each", what,
                    die.suspend_commands - suspends_before, die.resume_commands - resumes_before));
    check(w.suspensions == 1, $sformatf("%s: %0d suspensions took effect, expected 1", what, w.suspensions));
    check(w.op_ends.size() == 1, $sformatf("%s: the erase ended %0d times, expected once", what, w.op_ends.size()));
    check(w.reads.size() == 2, $sformatf("%s: %0d array reads reached the lun, expected 2", what, w.reads.size()));
    if (w.op_ends.size() != 1) return;

    // the nand reads of both rows against the erase's end
    blocked_read = read_of_row(w, erased_row);
    passing_read = read_of_row(w, other_row);
    check(passing_read >= 0 && w.reads[passing_read].suspension == 1 && w.reads[passing_read].at < w.op_ends[0],
          $sformatf("%s: the read of block %0d did not run inside the suspension", what, other_block));
    check(blocked_read >= 0 && w.reads[blocked_read].suspension == 0 && w.reads[blocked_read].at > w.op_ends[0],
          $sformatf("%s: the read of the erased block %0d did not wait for the erase's end at %0d (00h at %0d)", what,
                    erased_block, w.op_ends[0], blocked_read >= 0 ? w.reads[blocked_read].at : 0));
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t record = tb_top.targets[ch][ce].events[i];
      if (record.cmd == 8'h30 && record.value == erased_row) begin
        check(record.at > w.op_ends[0], $sformatf("%s: 30h of the erased block at %0d, before the erase ended at %0d",
                                                  what, record.at, w.op_ends[0]));
      end
    end

    // on the bus the erase's status read comes between its end and the waiting read
    first_read = find_cycle(log, 0, CYC_CMD, ce, 8'h00, w.op_ends[0]);
    check(first_read >= 0 && is_cycle(log, first_read + 6, CYC_CMD, ce) && log.cycles[first_read + 6].value == 8'h30,
          $sformatf("%s: no 00h, address and 30h on ce %0d after the erase ended", what, ce));
    if (first_read >= 0 && first_read + 5 < log.cycles.size()) begin
      bit [23:0] row = {log.cycles[first_read + 5].value, log.cycles[first_read + 4].value,
                        log.cycles[first_read + 3].value};
      check(row == erased_row, $sformatf("%s: the first read after the erase addresses row %06h, expected %06h", what,
                                         row, erased_row));
      for (int i = 0; i < first_read; i++) begin
        if (is_cycle(log, i, CYC_CMD, ce) && log.cycles[i].value == 8'h78 && log.cycles[i].at >= w.op_ends[0]) status_reads++;
      end
      check(status_reads != 0, $sformatf("%s: no 78h status read between the erase's end and the read of its block", what));
    end

    // completions: the erase ahead of the read of its block, which sees the erased page
    check(erase_entry.got_status == ST_SUCCESS && passing.got_status == ST_SUCCESS,
          $sformatf("%s: erase %s and read of block %0d %s, expected SUCCESS", what, status_name(erase_entry.got_status),
                    other_block, status_name(passing.got_status)));
    check(erase_entry.completion_rank < blocked.completion_rank,
          $sformatf("%s: the read of the erased block completed before the erase (ranks %0d and %0d)", what,
                    blocked.completion_rank, erase_entry.completion_rank));
    check(blocked.got_status inside {ST_SUCCESS, ST_UNCORRECTABLE},
          $sformatf("%s: the read of the erased block completed %s, expected SUCCESS or UNCORRECTABLE", what,
                    status_name(blocked.got_status)));
    check(slots_matching(blocked, programmed) == 0,
          $sformatf("%s: the read of the erased block returned %0d slots of the data programmed before the erase", what,
                    slots_matching(blocked, programmed)));
    check(!tb_top.targets[ch][ce].page_written(lun, erased_row), $sformatf("%s: block %0d not erased", what,
                                                                           erased_block));
    note($sformatf("%s: erase ended at %0d, read of block %0d at %0d in the suspension, read of block %0d at %0d, %s",
                   what, w.op_ends[0], other_block, passing_read >= 0 ? w.reads[passing_read].at : 0, erased_block,
                   blocked_read >= 0 ? w.reads[blocked_read].at : 0, status_name(blocked.got_status)));
    tb_top.phy_times[ch].t_bers = 5000;
    hit("erase_block_read");
  endtask

  static task test_erase_block_read();
    suspend_setup();
    fork
      erase_block_read_case(0, 0, 0);
      erase_block_read_case(3, 2, 1);
    join
    wait_quiet(200_000);
    check_ring_idle();
  endtask

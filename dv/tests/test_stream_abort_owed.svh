  localparam int unsigned SAO_CH = 2;
  localparam int unsigned SAO_BEATS_BEFORE = 200;
  localparam int unsigned SAO_HOLD = 3000;
  localparam int unsigned SAO_BEAT_WAIT = 4096;

  // A program has asked for its page and taken part of it when its channel is aborted. The host
  // holds the rest back, then sends it, and the program completes ABORTED after the last beat.
  static task test_stream_abort_owed();
    pnf_expect erase_entry;
    pnf_expect owed;
    pnf_expect behind;
    pnf_expect waiting;
    pnf_expect blocked;
    pnf_expect later[$];
    pnf_expect e;
    longint unsigned abort_at;
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();

    side_traffic_start(SAO_CH);
    program_known(SAO_CH, 0, 0, 30, 0);
    tb_stream_top.phy_times[SAO_CH].t_bers = 20_000;
    start_log(SAO_CH, 1);
    submit(make_desc(OPC_ERASE, SAO_CH, 0, 0, 35), erase_entry);
    wait_kind(SAO_CH, 0, 0, KIND_ERASE);
    tb_stream_top.phy_times[SAO_CH].t_bers = 3000;

    // the owed program, a read chained behind it, a program that is not staged and a read that waits for its lun
    submit(make_desc(OPC_PROGRAM, SAO_CH, 1, 0, 31, 0, 9), owed);
    only(owed, ST_ABORTED);
    wdata_hold_cid = owed.desc.cid;
    wdata_hold_beat = SAO_BEATS_BEFORE;
    wdata_hold = 1'b1;
    while (!requested.exists(owed.desc.cid)) clocks(1);
    submit(make_desc(OPC_READ, SAO_CH, 1, 0, 31, 0, 9), behind);
    only(behind, ST_ABORTED);
    submit(make_desc(OPC_PROGRAM, SAO_CH, 2, 1, 32, 0, 9), waiting);
    only(waiting, ST_ABORTED);
    submit(make_desc(OPC_READ, SAO_CH, 0, 0, 30, 0, 9), blocked);
    only(blocked, ST_ABORTED);
    while (wdata_cid != owed.desc.cid || wdata_beat < SAO_BEATS_BEFORE || !tag_of_cid.exists(blocked.desc.cid)) clocks(1);
    clocks(200);
    check(!owed.completed && wdata_cid == owed.desc.cid && wdata_beat == SAO_BEATS_BEFORE,
          $sformatf("the owed program took %0d beats before the abort, expected %0d", wdata_beat, SAO_BEATS_BEFORE));

    reg_write(ch_reg(SAO_CH, CH_ABORT), 32'h1);
    abort_at = tb_stream_top.cycle;
    hit("abort_with_page_owed");
    clocks(SAO_HOLD);
    check(!owed.completed, $sformatf("the owed program completed %0d clocks after the abort with %0d of %0d beats sent",
                                     owed.completed_cycle - abort_at, SAO_BEATS_BEFORE, HOST_PAGE_BEATS + 1));
    check(waiting.completed && !requested.exists(waiting.desc.cid),
          "the program that was not staged did not complete ABORTED without a data request during the hold");

    // the rest of the page
    wdata_longest_wait = 0;
    wdata_hold = 1'b0;
    wait_done(owed, 100_000);
    wait_done(behind, 100_000);
    wait_done(blocked, 100_000);
    wait_done(erase_entry, 100_000);
    check(wdata_longest_wait <= SAO_BEAT_WAIT,
          $sformatf("a beat of the owed page waited %0d clocks, more than %0d", wdata_longest_wait, SAO_BEAT_WAIT));
    check(page_sent_cycle.exists(owed.desc.cid) && owed.completed_cycle > page_sent_cycle[owed.desc.cid],
          "the owed program completed before its last beat");
    check(!tb_stream_top.targets[SAO_CH][1].page_written(0, row_of(0, 31, 0)) && count_events(SAO_CH, 1, 8'h10) == 0,
          "the aborted program reached the array");
    wait_sweep_done(SAO_CH);
    note($sformatf("owed program completed %0d clocks after the abort and %0d after its last beat, longest beat wait %0d",
                   owed.completed_cycle - abort_at, owed.completed_cycle - page_sent_cycle[owed.desc.cid],
                   wdata_longest_wait));

    // the channel carries on, both buffers in use
    submit(make_desc(OPC_PROGRAM, SAO_CH, 1, 0, 33, 0, 9), e);
    later.push_back(e);
    submit(make_desc(OPC_PROGRAM, SAO_CH, 1, 1, 34, 0, 5, 1'b1), e);
    later.push_back(e);
    submit(make_desc(OPC_READ, SAO_CH, 0, 0, 30, 0, 9), e);
    later.push_back(e);
    foreach (later[i]) wait_done(later[i], 100_000);
    submit(make_desc(OPC_READ, SAO_CH, 1, 0, 33, 0, 9), e);
    later.push_back(e);
    submit(make_desc(OPC_READ, SAO_CH, 1, 1, 34, 0, 5, 1'b1), e);
    later.push_back(e);
    foreach (later[i]) wait_done(later[i], 100_000);

    side_traffic_stop();
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

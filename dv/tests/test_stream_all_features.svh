  localparam int unsigned SAF_CH = 1;
  localparam int unsigned SAF_RETRY_LEN = 7;
  localparam longint unsigned SAF_SUSPEND_T_BERS = 40_000;
  localparam longint unsigned SAF_BLOCKER_T_BERS = 20_000;

  // suspend and resume programs, retry tables and their length, committed while the channel runs
  static task saf_load();
    bit [7:0] offsets[$];
    pnf_expect live[$];
    pnf_expect e;
    for (int n = 0; n < 4; n++) begin
      submit(make_desc(OPC_PROGRAM, SAF_CH, 3, 1, 700, n, 1 + 2 * n, n[0]), e);
      live.push_back(e);
      submit(make_desc(OPC_READ, SAF_CH, 3, 1, 700, n, 1 + 2 * n, n[0]), e);
      live.push_back(e);
    end
    write_shadow_suspend(SAF_CH);
    for (int ce = 0; ce < NUM_CE; ce++) begin
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, SAF_RETRY_LEN);
        load_retry_table(SAF_CH, ce, lun, offsets);
      end
    end
    set_retry_length(SAF_CH, SAF_RETRY_LEN);
    check(!live[$].completed, "the tables were staged while commands of the channel were in flight");
    commit_channel(SAF_CH);
    hit("commit_sequence_table");
    hit("commit_retry_table");
    reg_expect(active_reg(SAF_CH, BANK_ENTRY + 4 * EP_SUSPEND), 32'h8000_0000 | SUSPEND_PC, '1, "active EP_SUSPEND");
    reg_expect(active_reg(SAF_CH, BANK_ENTRY + 4 * EP_RESUME), 32'h8000_0000 | RESUME_PC, '1, "active EP_RESUME");
    reg_expect(active_reg(SAF_CH, BANK_RETRY_LEN), SAF_RETRY_LEN, 32'hF, "active RETRY_LEN");
    reg_expect(active_reg(SAF_CH, BANK_RETRY + 20'h40 * 5 + 4 * 3), 32'h30, '1, "active RETRY[5][3]");
    reg_expect(active_reg(SAF_CH, BANK_ENTRY + 4 * EP_RETRY_READ), reset_entry(EP_RETRY_READ), '1,
               "active ENTRY[8]");
    foreach (live[i]) wait_done(live[i]);
  endtask

  // an erase pair queued behind a long erase of the same lun, so that both halves wait together
  static task saf_erase_pair();
    pnf_expect blocker;
    pnf_expect ea;
    pnf_expect eb;
    string what = $sformatf("ch %0d erase pair", SAF_CH);
    no_suspension(SAF_CH, 0);
    program_known(SAF_CH, 0, 0, 40, 0);
    program_known(SAF_CH, 0, 0, 41, 0);
    target_times(SAF_CH, 0, SAF_BLOCKER_T_BERS);
    submit(make_desc(OPC_ERASE, SAF_CH, 0, 0, 300), blocker);
    wait_kind(SAF_CH, 0, 0, KIND_ERASE);
    shared_times(SAF_CH, 0);
    start_log(SAF_CH, 0);
    submit(pair_desc(OPC_ERASE, SAF_CH, 0, 0, 40), ea);
    submit(pair_desc(OPC_ERASE, SAF_CH, 0, 0, 41), eb);
    while (!tag_of_cid.exists(eb.desc.cid)) clocks(1);
    clocks(100);
    check(tb_stream_top.targets[SAF_CH][0].lun[0].busy(model_now(SAF_CH)),
          $sformatf("%s: the blocking erase ended before both halves were taken", what));
    wait_done(ea);
    wait_done(eb);
    wait_done(blocker);
    check(count_events(SAF_CH, 0, 8'hD0, 0) == 1,
          $sformatf("%s: %0d erase confirms on the bus, expected one multi-plane erase", what,
                    count_events(SAF_CH, 0, 8'hD0, 0)));
    for (int k = 0; k < 2; k++) begin
      check(!tb_stream_top.targets[SAF_CH][0].page_written(0, row_of(0, 40 + k, 0)),
            $sformatf("%s: block %0d is not erased in the array", what, 40 + k));
    end
    tb_stream_top.targets[SAF_CH][0].log_events = 1'b0;
    hit("pair_erase");
  endtask

  // an erase of CE 1 with its own long busy time, suspended by one read and then by two reads
  // queued together
  static task saf_suspend();
    pnf_expect erase_entry;
    pnf_expect reads[$];
    pnf_expect e;
    lun_watch w;
    string what = $sformatf("ch %0d ce 1 erase suspension", SAF_CH);

    program_known(SAF_CH, 1, 0, 10, 0);
    program_known(SAF_CH, 1, 0, 11, 0, 4, 1'b1);
    target_times(SAF_CH, 1, SAF_SUSPEND_T_BERS);
    start_watch(SAF_CH, 1, 0, w);

    submit(make_desc(OPC_ERASE, SAF_CH, 1, 0, 20), erase_entry);
    wait_kind(SAF_CH, 1, 0, KIND_ERASE);
    clocks(2000);
    run_wait(make_desc(OPC_READ, SAF_CH, 1, 0, 10, 0, 9), e);
    submit(make_desc(OPC_READ, SAF_CH, 1, 0, 11, 0, 4, 1'b1), e);
    reads.push_back(e);
    submit(make_desc(OPC_READ, SAF_CH, 1, 0, 10, 0, 9), e);
    reads.push_back(e);
    foreach (reads[i]) wait_done(reads[i]);
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;

    // The two queued reads share a suspension only when a second buffer is free in time, and the
    // other CEs of the channel hold buffers meanwhile, so they may take one suspension each.
    check(w.reads.size() == 3, $sformatf("%s: %0d reads reached the lun, expected 3", what, w.reads.size()));
    if (w.reads.size() == 3) begin
      check(w.reads[0].suspension == 1 && w.reads[1].suspension == 2 && w.reads[2].suspension inside {2, 3},
            $sformatf("%s: reads ran in suspensions %0d, %0d and %0d, expected 1, 2 and 2 or 3", what,
                      w.reads[0].suspension, w.reads[1].suspension, w.reads[2].suspension));
      check_resumes(w, w.reads[2].suspension, what);
      check(w.op_ends.size() == 1 && w.op_ends[0] > w.reads[2].at, $sformatf("%s: the erase ended once, after every read",
                                                                             what));
    end
    check_suspend_latency(w, what);
    check(erase_entry.got_status == ST_SUCCESS, $sformatf("%s: the erase completed %s", what,
                                                          status_name(erase_entry.got_status)));
    check(!tb_stream_top.targets[SAF_CH][1].page_written(0, row_of(0, 20, 0)), $sformatf("%s: block 20 erased", what));
    shared_times(SAF_CH, 1);
    hit("erase_suspension");
  endtask

  // A read whose failed slots decode near the right offset. The data-out is counted on its own CE,
  // because the other CEs of the channel move data at the same time.
  static task saf_retry(int unsigned ce, int unsigned lun, int unsigned block, int unsigned t_level,
                           int unsigned counts[SLOTS_PER_PAGE], bit [7:0] right, bit scramble,
                           int unsigned expected_steps);
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_READ, SAF_CH, ce, lun, block, 0, t_level, scramble);
    int unsigned epoch = channel_epoch[SAF_CH];
    longint unsigned beats;
    longint unsigned beats_after;
    longint unsigned unused;
    longint unsigned want_beats;
    string what = $sformatf("ch %0d ce %0d lun %0d retry at t %0d", SAF_CH, ce, lun, T_STEP * t_level);

    program_known(SAF_CH, ce, lun, block, 0, t_level, scramble);
    inject_retry_errors(desc, counts, right, 3, 8);
    start_log(SAF_CH, ce);
    phy_dout(SAF_CH, ce, epoch, beats, unused);
    run_wait(desc, e, 600_000);
    phy_dout(SAF_CH, ce, epoch, beats_after, unused);
    beats = beats_after - beats;

    check(e.retry_steps == expected_steps, $sformatf("%s: reference model predicts step %0d, the case was built for %0d",
                                                     what, e.retry_steps, expected_steps));
    check(e.got_status == ST_SUCCESS, $sformatf("%s: completed %s", what, status_name(e.got_status)));
    if (e.retry_steps > 0) begin
      check_offset_writes(SAF_CH, ce, lun, e.retry_bank, epoch, e.retry_steps, what);
      check(count_events(SAF_CH, ce, 8'h30, lun) == e.retry_steps + 1,
            $sformatf("%s: %0d array reads on the bus, expected %0d", what, count_events(SAF_CH, ce, 8'h30, lun),
                      e.retry_steps + 1));
      want_beats = PAGE_BEATS + PAGE_BEATS / SLOTS_PER_PAGE * e.reread_slots;
      check(beats == want_beats, $sformatf("%s: %0d data-out beats, expected a page and %0d re-read slots (%0d)", what,
                                           beats, e.reread_slots, want_beats));
      hit($sformatf("retry_steps_%0d", e.retry_steps));
    end
    note($sformatf("%s: status %s, %0d retry steps", what, status_name(e.got_status), e.retry_steps));
    tb_stream_top.targets[SAF_CH][ce].log_events = 1'b0;
    clear_errors(desc);
  endtask

  // program pair and read pair of one lun, each queued behind a long erase
  static task saf_pairs(int unsigned ce, int unsigned lun, int unsigned block, int unsigned page);
    pnf_expect blocker;
    pnf_expect halves[2];
    pnf_desc_t descs[2];
    string what = $sformatf("ch %0d ce %0d lun %0d pairs of blocks %0d and %0d", SAF_CH, ce, lun, block, block + 1);
    for (int pass = 0; pass < 2; pass++) begin
      pnf_opcode_e opcode = pass == 0 ? OPC_PROGRAM : OPC_READ;
      bit [7:0] confirm = pass == 0 ? 8'h11 : 8'h32;
      target_times(SAF_CH, ce, SAF_BLOCKER_T_BERS);
      submit(make_desc(OPC_ERASE, SAF_CH, ce, lun, 301 + pass), blocker);
      wait_kind(SAF_CH, ce, lun, KIND_ERASE);
      shared_times(SAF_CH, ce);
      start_log(SAF_CH, ce);
      foreach (descs[k]) begin
        descs[k] = pair_desc(opcode, SAF_CH, ce, lun, block + k, page, 1'b1);
        submit(descs[k], halves[k]);
      end
      while (!tag_of_cid.exists(halves[1].desc.cid)) clocks(1);
      clocks(100);
      check(tb_stream_top.targets[SAF_CH][ce].lun[lun].busy(model_now(SAF_CH)),
            $sformatf("%s: the blocking erase ended before both halves were taken", what));
      foreach (halves[k]) wait_done(halves[k]);
      wait_done(blocker);
      check(count_events(SAF_CH, ce, confirm, lun) == 1,
            $sformatf("%s: %0d first-plane confirms %02h on the bus, expected one pair", what,
                      count_events(SAF_CH, ce, confirm, lun), confirm));
      tb_stream_top.targets[SAF_CH][ce].log_events = 1'b0;
      hit(pass == 0 ? "pair_program" : "pair_read");
    end
  endtask

  static task test_stream_all_features();
    int unsigned counts_step3[SLOTS_PER_PAGE];
    int unsigned counts_step2[SLOTS_PER_PAGE];
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    cmd_gap_pct = 10;
    wdata_gap_pct = 10;
    rdata_stall_pct = 30;
    cmpl_stall_pct = 30;
    bring_up();
    read_epochs();
    side_traffic_start(SAF_CH);
    saf_load();

    // erase pair, suspension and two retry loops at once
    slot_counts(counts_step3, 20, 16'h0024, 200);
    slot_counts(counts_step2, 12, 16'h8001, 200);
    fork
      saf_erase_pair();
      saf_suspend();
      saf_retry(2, 0, 10, 9, counts_step3, 8'h30, 1'b0, 3);
      saf_retry(3, 1, 11, 2, counts_step2, 8'h20, 1'b1, 2);
    join

    profile_commit_in_dout(SAF_CH, 0, 1, 50);

    // program and read pairs need both buffers, so they run alone on the channel
    saf_pairs(0, 1, 30, 0);

    side_traffic_stop();
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

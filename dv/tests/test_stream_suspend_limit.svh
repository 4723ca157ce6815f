  // one read at a time mid-erase: the read after the limit waits for the erase
  static task suspend_limit_case(int unsigned ch, int unsigned limit);
    pnf_expect erase_entry;
    pnf_expect e;
    pnf_expect last;
    lun_watch w;
    pnf_ref_suspend_plan plan = new(limit, 1);
    string what = $sformatf("ch %0d suspend limit %0d", ch, limit);
    set_lun_limits(ch, 2, 1, limit, 1);
    for (int page = 0; page <= limit; page++) program_known(ch, 2, 1, 10, page, 1 + page, page[0]);
    tb_stream_top.phy_times[ch].t_bers = 25_000;
    start_watch(ch, 2, 1, w);

    submit(make_desc(OPC_ERASE, ch, 2, 1, 21), erase_entry);
    wait_kind(ch, 2, 1, KIND_ERASE);
    clocks(1500);
    for (int n = 0; n <= limit; n++) begin
      if (n == limit && w.op_ends.size() != 0) fail($sformatf("%s: the erase ended before the last read was sent", what));
      run_wait(make_desc(OPC_READ, ch, 2, 1, 10, n, 1 + n, n[0]), e);
      last = e;
    end
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;

    check(w.reads.size() == limit + 1, $sformatf("%s: %0d reads reached the lun, expected %0d", what, w.reads.size(),
                                                 limit + 1));
    check(w.op_ends.size() == 1, $sformatf("%s: the erase ended %0d times, expected once", what, w.op_ends.size()));
    if (w.op_ends.size() != 0) begin
      foreach (w.reads[i]) begin
        int unsigned want = plan.place(i, 1'b1);
        check(w.reads[i].suspension == want, $sformatf("%s: read %0d ran in suspension %0d, expected %0d", what, i,
                                                       w.reads[i].suspension, want));
        if (want == 0) begin
          check(w.reads[i].at > w.op_ends[0], $sformatf("%s: read %0d issued 00h at %0d, before the erase ended at %0d",
                                                        what, i, w.reads[i].at, w.op_ends[0]));
        end else begin
          check(w.reads[i].at < w.op_ends[0], $sformatf("%s: read %0d issued 00h at %0d, after the erase ended at %0d",
                                                        what, i, w.reads[i].at, w.op_ends[0]));
        end
      end
    end
    check_resumes(w, limit, what);
    check_suspend_latency(w, what);
    check(erase_entry.completed_cycle < last.completed_cycle, $sformatf("%s: the erase completed before the last read",
                                                                        what));

    // the count starts again with the next erase
    start_watch(ch, 2, 1, w);
    submit(make_desc(OPC_ERASE, ch, 2, 1, 22), erase_entry);
    wait_kind(ch, 2, 1, KIND_ERASE);
    clocks(1500);
    run_wait(make_desc(OPC_READ, ch, 2, 1, 10, 0, 1), e);
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;
    check(w.reads.size() == 1 && w.reads[0].suspension == 1,
          $sformatf("%s: the next erase is suspended again for a read", what));
    check_suspend_latency(w, what);
    hit($sformatf("suspend_limit_%0d", limit));
    tb_stream_top.phy_times[ch].t_bers = 5000;
  endtask

  static task test_stream_suspend_limit();
    hold_reset();
    set_nand_times(1500, 2500, 5000);
    rdata_stall_pct = 30;
    cmpl_stall_pct = 30;
    bring_up();
    read_epochs();
    load_suspend_programs(0);
    load_suspend_programs(1);
    side_traffic_start(0, 1);

    fork
      suspend_limit_case(0, 3);
      suspend_limit_case(1, 2);
    join

    side_traffic_stop();
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

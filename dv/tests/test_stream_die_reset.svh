  localparam int unsigned SDR_CH = 3;
  localparam int unsigned SDR_CE = 1;

  // programs with read-back on one CE
  static task bystander_traffic(int unsigned ch, int unsigned ce, int unsigned count);
    pnf_expect waiting[$];
    pnf_expect e;
    for (int n = 0; n < count; n++) begin
      submit(make_desc(OPC_PROGRAM, ch, ce, n % 2, 90 + n, 0, 9, n % 2), e);
      waiting.push_back(e);
      submit(make_desc(OPC_READ, ch, ce, n % 2, 90 + n, 0, 9, n % 2), e);
      waiting.push_back(e);
    end
    foreach (waiting[i]) wait_done(waiting[i], 400_000);
  endtask

  static function void only(pnf_expect e, pnf_status_e status);
    e.status_mask = '0;
    e.allow(status);
  endfunction

  // FFh to lun 0 mid-program, lun 1 of the CE programming too, reads queued behind
  static task test_stream_die_reset();
    pnf_expect programs[2];
    pnf_expect reads[$];
    pnf_expect reset;
    pnf_expect e;
    int reset_event;
    int unsigned array_reads;
    hold_reset();
    set_nand_times(2000, 2000, 5000);
    wdata_gap_pct = 20;
    rdata_stall_pct = 30;
    cmpl_stall_pct = 30;
    bring_up();
    read_epochs();
    side_traffic_start(SDR_CH);

    for (int page = 0; page < 3; page++) program_known(SDR_CH, SDR_CE, 0, 1, page, 9, page == 1);
    program_known(SDR_CH, SDR_CE, 1, 2, 0);
    target_times(SDR_CH, SDR_CE, 5000, 40_000);
    start_log(SDR_CH, SDR_CE);

    fork
      bystander_traffic(SDR_CH, SDR_CE + 1, 4);
      begin
        submit(make_desc(OPC_PROGRAM, SDR_CH, SDR_CE, 0, 5, 0, 9), programs[0]);
        submit(make_desc(OPC_PROGRAM, SDR_CH, SDR_CE, 1, 6, 0, 9), programs[1]);
        wait_kind(SDR_CH, SDR_CE, 0, KIND_PROGRAM);
        wait_kind(SDR_CH, SDR_CE, 1, KIND_PROGRAM);
        for (int page = 0; page < 3; page++) begin
          submit(make_desc(OPC_READ, SDR_CH, SDR_CE, 0, 1, page, 9, page == 1), e);
          reads.push_back(e);
        end
        submit(make_desc(OPC_READ, SDR_CH, SDR_CE, 0, 5, 0, 9), e);
        reads.push_back(e);
        submit(make_desc(OPC_READ, SDR_CH, SDR_CE, 1, 2, 0, 9), e);
        reads.push_back(e);
        only(programs[0], ST_ABORTED_BY_RESET);
        only(programs[1], ST_ABORTED_BY_RESET);
        submit(make_desc(OPC_RESET_LUN, SDR_CH, SDR_CE, 0), reset);
        hit("reset_with_both_luns_programming");
        wait_done(reset, 200_000);
        foreach (reads[i]) wait_done(reads[i], 400_000);
        wait_done(programs[0], 10_000);
        wait_done(programs[1], 10_000);
      end
    join
    check(!tb_stream_top.targets[SDR_CH][SDR_CE].page_written(0, row_of(0, 5, 0)),
          "the program stopped by FFh was completed in the array");
    check(!tb_stream_top.targets[SDR_CH][SDR_CE].page_written(1, row_of(1, 6, 0)),
          "the CE mate's program stopped by FFh was completed in the array");

    // the queued reads go out after the reset
    reset_event = first_event_after(SDR_CH, SDR_CE, 0, 8'hFF);
    check(reset_event >= 0, "no FFh on the bus");
    if (reset_event >= 0) begin
      // the read behind the stopped program finds its page erased, which may fail to decode
      array_reads = count_events(SDR_CH, SDR_CE, 8'h30);
      check(array_reads >= reads.size() && array_reads <= reads.size() + ref_model.bank_retry_len[SDR_CH][0],
            $sformatf("%0d array reads, expected %0d to %0d", array_reads, reads.size(),
                      reads.size() + ref_model.bank_retry_len[SDR_CH][0]));
      foreach (tb_stream_top.targets[SDR_CH][SDR_CE].events[i]) begin
        if (tb_stream_top.targets[SDR_CH][SDR_CE].events[i].cmd == 8'h30 && i < reset_event) begin
          fail("a queued read reached the array before the reset");
        end
      end
    end
    tb_stream_top.targets[SDR_CH][SDR_CE].log_events = 1'b0;
    shared_times(SDR_CH, SDR_CE);

    // the lun takes traffic again
    bystander_traffic(SDR_CH, SDR_CE, 2);
    side_traffic_stop();
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

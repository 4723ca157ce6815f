  localparam int unsigned SOF_CH = 1;

  static task expect_quiet_bus(int unsigned ch, int unsigned clocks_to_watch);
    int unsigned busy = 0;
    repeat (clocks_to_watch) begin
      @(posedge tb_stream_top.clk);
      if (tb_stream_top.phy_ce_n[ch] != '1) busy++;
    end
    check(busy == 0, $sformatf("ch %0d: a chip enable was asserted in %0d of %0d clocks while the channel was offline", ch,
                               busy, clocks_to_watch));
  endtask

  static task wait_sweep_done(int unsigned ch, int unsigned limit = 20_000);
    logic [31:0] status;
    longint unsigned start = tb_stream_top.cycle;
    do begin
      reg_read(ch_reg(ch, CH_STATUS), status);
      if (!status[CH_STATUS_SWEEP_BUSY]) break;
      clocks(32);
    end while (tb_stream_top.cycle - start < limit);
    check(!status[CH_STATUS_SWEEP_BUSY], $sformatf("ch %0d: CH_STATUS.SWEEP_BUSY still set %0d clocks after the offline write",
                                                   ch, limit));
  endtask

  static function int unsigned confirms_since(int unsigned ch, int unsigned ce, longint unsigned at);
    int unsigned count = 0;
    foreach (tb_stream_top.targets[ch][ce].events[i]) begin
      if (tb_stream_top.targets[ch][ce].events[i].at >= at &&
          tb_stream_top.targets[ch][ce].events[i].cmd inside {8'h30, 8'h10, 8'hD0}) count++;
    end
    return count;
  endfunction

  // offline with 40 commands queued on four luns, the host slow to send pages
  static task test_stream_offline();
    pnf_expect queued[$];
    pnf_expect late[$];
    pnf_expect e;
    longint unsigned offline_at;
    longint unsigned offline_model_at;
    int unsigned ran_before = 0;
    int unsigned ran = 0;
    int unsigned aborted = 0;
    int unsigned owed = 0;
    int unsigned confirms = 0;
    logic [31:0] status;
    hold_reset();
    set_nand_times(1000, 2000, 5000);
    wdata_gap_pct = 60;
    rdata_stall_pct = 30;
    cmpl_stall_pct = 30;
    bring_up();
    read_epochs();
    side_traffic_start(SOF_CH);

    for (int lun = 0; lun < 4; lun++) program_known(SOF_CH, lun / 2, lun % 2, 40, 0, 9, lun % 2);
    tb_stream_top.phy_times[SOF_CH].t_r = 4000;
    tb_stream_top.phy_times[SOF_CH].t_prog = 4000;
    start_log(SOF_CH, 0);
    start_log(SOF_CH, 1);

    for (int n = 0; n < 40; n++) begin
      int unsigned lun = n % 4;
      if (n % 3 == 0) submit(make_desc(OPC_PROGRAM, SOF_CH, lun / 2, lun % 2, 41 + n, 0, 9), e);
      else submit(make_desc(OPC_READ, SOF_CH, lun / 2, lun % 2, 40, 0, 9, lun % 2), e);
      e.allow(ST_ABORTED);
      queued.push_back(e);
    end
    while (!tag_of_cid.exists(queued[$].desc.cid)) clocks(1);
    clocks(200);

    reg_write(ch_reg(SOF_CH, CH_CTRL), 32'h0000_0F01);
    ref_model.offline[SOF_CH] = 1'b1;
    offline_at = tb_stream_top.cycle;
    offline_model_at = model_now(SOF_CH);
    hit("offline_with_40_queued");
    for (int n = 0; n < 3; n++) begin
      submit(make_desc(OPC_READ, SOF_CH, 0, 0, 40, 0, 9), e);
      late.push_back(e);
      submit(make_desc(OPC_PROGRAM, SOF_CH, 1, 1, 80 + n, 0, 9), e);
      late.push_back(e);
    end
    wait_sweep_done(SOF_CH, 200_000);
    foreach (queued[i]) wait_done(queued[i], 200_000);
    foreach (late[i]) wait_done(late[i], 20_000);

    foreach (queued[i]) begin
      if (queued[i].got_status == ST_ABORTED) begin
        aborted++;
        if (requested.exists(queued[i].desc.cid)) owed++;
      end else if (queued[i].completed_cycle <= offline_at) begin
        ran_before++;
      end else begin
        ran++;
      end
    end
    for (int ce = 0; ce < 2; ce++) confirms += confirms_since(SOF_CH, ce, offline_model_at);
    note($sformatf("ch %0d offline: %0d commands done before, %0d ran after the offline write, %0d aborted (%0d with a page sent), %0d array operations after it",
                   SOF_CH, ran_before, ran, aborted, owed, confirms));
    check(aborted != 0, "no queued command was left to abort at the offline write");
    if (owed != 0) hit("abort_with_data_owed");
    foreach (late[i]) check(!requested.exists(late[i].desc.cid), "a program sent to the offline channel had a data request");
    // one dispatched operation per lun, and a read whose data still waits in one of the two page
    // buffers for the host, can complete normally after the offline write
    check(ran <= 4 + 2, $sformatf("%0d queued commands ran after the offline write, at most 6 can", ran));
    check(confirms <= ran, $sformatf("%0d array operations started after the offline write for %0d commands that ran",
                                     confirms, ran));
    reg_read(ch_reg(SOF_CH, CH_STATUS), status);
    check(status[CH_STATUS_OFFLINE], "CH_STATUS.OFFLINE is clear while offline");
    expect_quiet_bus(SOF_CH, 5000);

    // back in service
    reg_write(ch_reg(SOF_CH, CH_CTRL), 32'h0000_0F00);
    ref_model.offline[SOF_CH] = 1'b0;
    tb_stream_top.phy_times[SOF_CH].t_r = 1000;
    tb_stream_top.phy_times[SOF_CH].t_prog = 2000;
    tb_stream_top.targets[SOF_CH][0].log_events = 1'b0;
    tb_stream_top.targets[SOF_CH][1].log_events = 1'b0;
    wdata_gap_pct = 10;
    for (int lun = 0; lun < 4; lun++) begin
      program_known(SOF_CH, lun / 2, lun % 2, 60, 0, 3, 1'b1);
      run_wait(make_desc(OPC_READ, SOF_CH, lun / 2, lun % 2, 60, 0, 3, 1'b1), e);
    end

    side_traffic_stop();
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

  static function int unsigned confirms_since(int unsigned ch, int unsigned ce, longint unsigned at);
    int unsigned count = 0;
    foreach (tb_top.targets[ch][ce].events[i]) begin
      if (tb_top.targets[ch][ce].events[i].at >= at && tb_top.targets[ch][ce].events[i].cmd inside {8'h30, 8'h10, 8'hD0}) begin
        count++;
      end
    end
    return count;
  endfunction

  static task expect_quiet_bus(int unsigned ch, int unsigned clocks_to_watch);
    int unsigned busy = 0;
    repeat (clocks_to_watch) begin
      @(posedge tb_top.clk);
      if (tb_top.phy_ce_n[ch] != '1) busy++;
    end
    check(busy == 0, $sformatf("ch %0d: a chip enable was asserted in %0d of %0d clocks while the channel was offline", ch,
                               busy, clocks_to_watch));
  endtask

  // offline with 40 commands queued on four luns
  static task offline_with_queue(int unsigned ch);
    pnf_expect queued[$];
    pnf_expect late[$];
    pnf_expect e;
    longint unsigned offline_at;
    int unsigned ran = 0;
    int unsigned aborted = 0;
    int unsigned confirms = 0;
    logic [31:0] status;

    for (int lun = 0; lun < 4; lun++) program_page(ch, lun / 2, lun % 2, 40, 0, 9, lun % 2);
    tb_top.phy_times[ch].t_r = 4000;
    tb_top.phy_times[ch].t_prog = 4000;
    start_log(ch, 0);
    start_log(ch, 1);

    for (int n = 0; n < 40; n++) begin
      int unsigned lun = n % 4;
      if (n % 3 == 0) submit(make_desc(OPC_PROGRAM, ch, lun / 2, lun % 2, 41 + n, 0, 9), e, null, 0, 1'b0);
      else submit(make_desc(OPC_READ, ch, lun / 2, lun % 2, 40, 0, 9, lun % 2), e, null, 0, 1'b0);
      e.allow(ST_ABORTED);
      queued.push_back(e);
    end
    doorbell();
    clocks(3000);

    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF01);
    ref_model.offline[ch] = 1'b1;
    offline_at = tb_top.cycle;
    hit("offline_with_40_queued");
    for (int n = 0; n < 3; n++) begin
      submit(make_desc(OPC_READ, ch, 0, 0, 40, 0, 9), e);
      late.push_back(e);
    end
    wait_sweep_done(ch);
    foreach (queued[i]) wait_done(queued[i], 200_000);
    foreach (late[i]) wait_done(late[i], 20_000);

    foreach (queued[i]) begin
      if (queued[i].got_status == ST_ABORTED) aborted++;
      else ran++;
    end
    for (int ce = 0; ce < 2; ce++) confirms += confirms_since(ch, ce, offline_at);
    note($sformatf("ch %0d offline: %0d commands ran, %0d aborted, %0d array operations after the offline write", ch, ran,
                   aborted, confirms));
    check(ran <= 4, $sformatf("ch %0d: %0d queued commands ran after the offline write, at most one per lun (4) can",
                              ch, ran));
    check(confirms <= ran, $sformatf("ch %0d: %0d array operations started after the offline write for %0d commands that ran",
                                     ch, confirms, ran));
    reg_read(ch_reg(ch, CH_STATUS), status);
    check(status[CH_STATUS_OFFLINE], $sformatf("ch %0d: CH_STATUS.OFFLINE is clear while offline", ch));
    expect_quiet_bus(ch, 5000);

    // back in service
    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF00);
    ref_model.offline[ch] = 1'b0;
    tb_top.phy_times[ch].t_r = 1000;
    tb_top.phy_times[ch].t_prog = 2000;
    bystander_traffic(ch, 0, 4);
    bystander_traffic(ch, 1, 4);
  endtask

  // abort of a channel whose staged program still has AXI reads outstanding
  static task abort_staged(int unsigned ch);
    pnf_expect staged;
    pnf_expect queued[$];
    pnf_expect e;
    pnf_ref_page page;
    pnf_desc_t desc;
    longint unsigned base;
    int unsigned waited = 0;

    program_page(ch, 0, 1, 60, 0, 9);
    submit(make_desc(OPC_PROGRAM, ch, 0, 0, 61, 0, 9), staged);
    base = buffer_of(staged.desc.cid);
    for (int n = 0; n < 6; n++) begin
      if (n % 2 == 0) submit(make_desc(OPC_READ, ch, 0, 1, 60, 0, 9), e);
      else submit(make_desc(OPC_PROGRAM, ch, 0, n % 2, 62 + n, 0, 9), e);
      e.allow(ST_ABORTED);
      queued.push_back(e);
    end
    while (!(tb_top.m_axi_arvalid && tb_top.m_axi_araddr >= base && tb_top.m_axi_araddr < base + PAGE_DATA_BYTES)) begin
      clocks(1);
      if (++waited == 100_000) break;
    end
    check(waited < 100_000, $sformatf("ch %0d: the program was never staged", ch));
    only(staged, ST_ABORTED);
    reg_write(ch_reg(ch, CH_ABORT), 32'h1);
    hit("abort_with_staged_program");
    wait_sweep_done(ch);
    wait_done(staged, 200_000);
    foreach (queued[i]) wait_done(queued[i], 200_000);
    check(!tb_top.targets[ch][0].page_written(0, row_of(0, 61, 0)),
          $sformatf("ch %0d: the aborted staged program reached the array", ch));

    // the next program takes a freed buffer and must carry only its own data
    desc = make_desc(OPC_PROGRAM, ch, 0, 0, 70, 0, 9);
    page = new();
    page.randomize_contents();
    submit(desc, e, page);
    wait_done(e, 400_000);
    check_raw_page(desc, page);
    desc.opcode = OPC_READ;
    submit(desc, e);
    wait_done(e, 400_000);
  endtask

  static task test_abort();
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    for (int ce = 0; ce < 2; ce++) begin
      no_suspension(2, ce);
      no_suspension(5, ce);
    end
    fork
      offline_with_queue(2);
      begin
        host_mem.backpressure(85, 100, 400);
        abort_staged(5);
        host_mem.quiet();
      end
      bystander_traffic(0, 3, 6);
      bystander_traffic(1, 4, 6);
      bystander_traffic(3, 5, 6);
    join
    wait_quiet(200_000);
    check_ring_idle();
  endtask

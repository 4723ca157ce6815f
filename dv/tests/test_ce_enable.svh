  // clocks in which one chip enable is asserted while a test watches it
  static bit ce_watch_on;
  static int unsigned ce_watch_low;

  static task ce_watch(int unsigned ch, int unsigned ce);
    while (ce_watch_on) begin
      @(posedge tb_top.clk);
      if (!tb_top.phy_ce_n[ch][ce]) ce_watch_low++;
    end
  endtask

  static task ce_watch_start(int unsigned ch, int unsigned ce);
    ce_watch_low = 0;
    ce_watch_on = 1'b1;
    fork
      ce_watch(ch, ce);
    join_none
  endtask

  static task ce_watch_stop();
    ce_watch_on = 1'b0;
    clocks(2);
  endtask

  static function int unsigned target_commands(int unsigned ch, int unsigned ce);
    int unsigned total = 0;
    for (int value = 0; value < 256; value++) total += tb_top.targets[ch][ce].cmd_count[value];
    return total;
  endfunction

  static task set_ce_enable(int unsigned ch, bit [7:0] enable, bit offline = 1'b0);
    logic [31:0] value = {16'd0, enable, 7'd0, offline};
    reg_write(ch_reg(ch, CH_CTRL), value);
    for (int ce = 0; ce < NUM_CE; ce++) ref_model.ce_enabled[ch][ce] = enable[ce];
    ref_model.offline[ch] = offline;
    reg_expect(ch_reg(ch, CH_CTRL), value, '1, $sformatf("CH_CTRL[%0d]", ch));
  endtask

  // CE 2 of channel 3 disabled while idle, re-enabled, then disabled with commands queued to it
  static task test_ce_enable();
    localparam int unsigned CH = 3;
    localparam int unsigned CE = 2;
    localparam bit [7:0] ENABLED = 8'hFF & ~(8'h1 << CE);
    pnf_opcode_e opcodes[$] = '{OPC_READ, OPC_PROGRAM, OPC_ERASE, OPC_READ_ID, OPC_READ_STATUS, OPC_RESET_LUN,
                                OPC_SET_FEATURE};
    pnf_desc_t kept_desc [2];
    pnf_ref_page kept_page [2];
    pnf_expect refused[$];
    pnf_expect queued[$];
    pnf_expect running;
    bit done_disabled[$];
    pnf_expect e;
    pnf_desc_t desc;
    pnf_ref_page page;
    int unsigned commands_before;
    int unsigned first_slot;
    longint unsigned disabled_at;

    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();

    // one page on each lun of the ce before it is disabled
    for (int lun = 0; lun < 2; lun++) begin
      kept_desc[lun] = make_desc(OPC_PROGRAM, CH, CE, lun, 30, 0, 9, lun);
      kept_page[lun] = new();
      kept_page[lun].randomize_contents();
      submit(kept_desc[lun], e, kept_page[lun]);
    end
    wait_quiet(200_000, "programs");

    // every opcode to the disabled ce, beside traffic on the enabled ones
    set_ce_enable(CH, ENABLED);
    commands_before = target_commands(CH, CE);
    start_log(CH, CE);
    ce_watch_start(CH, CE);
    fork
      begin
        for (int lun = 0; lun < 2; lun++) begin
          foreach (opcodes[i]) begin
            desc = make_desc(opcodes[i], CH, CE, lun, (opcodes[i] == OPC_PROGRAM) ? 31 : 30, 0, 9, lun);
            submit(desc, e);
            refused.push_back(e);
          end
        end
        foreach (refused[i]) wait_done(refused[i], 20_000);
      end
      bystander_traffic(CH, CE - 1, 2);
      bystander_traffic(CH, CE + 1, 2);
      bystander_traffic(CH + 1, CE, 2);
    join
    foreach (refused[i]) begin
      check(refused[i].got_status == ST_INVALID,
            $sformatf("opcode %0d to disabled ch %0d ce %0d lun %0d completed %s, expected INVALID",
                      refused[i].desc.opcode, CH, CE, refused[i].desc.lun, status_name(refused[i].got_status)));
    end

    // the ce check comes before the offline check
    set_ce_enable(CH, ENABLED, 1'b1);
    submit(make_desc(OPC_READ, CH, CE, 0, 30, 0, 9), e);
    wait_done(e, 20_000);
    check(e.got_status == ST_INVALID, $sformatf("read to a disabled ce of an offline channel completed %s, expected INVALID",
                                               status_name(e.got_status)));
    submit(make_desc(OPC_READ, CH, CE - 1, 0, 90, 0, 9), e);
    wait_done(e, 20_000);
    check(e.got_status == ST_OFFLINE, $sformatf("read to an enabled ce of an offline channel completed %s, expected OFFLINE",
                                               status_name(e.got_status)));
    set_ce_enable(CH, ENABLED);

    ce_watch_stop();
    check(ce_watch_low == 0, $sformatf("ch %0d ce %0d: chip enable asserted in %0d clocks while the ce was disabled", CH, CE,
                                       ce_watch_low));
    check(target_commands(CH, CE) == commands_before && tb_top.targets[CH][CE].events.size() == 0,
          $sformatf("ch %0d ce %0d: the nand model took %0d commands while the ce was disabled", CH, CE,
                    target_commands(CH, CE) - commands_before));
    hit("ce_disabled_intake");

    // re-enabled, the ce still holds its pages and takes new work
    set_ce_enable(CH, 8'hFF);
    for (int lun = 0; lun < 2; lun++) begin
      check_raw_page(kept_desc[lun], kept_page[lun]);
      desc = kept_desc[lun];
      desc.opcode = OPC_READ;
      submit(desc, e);
      wait_done(e);
    end
    desc = make_desc(OPC_PROGRAM, CH, CE, 1, 32, 0, 9);
    page = new();
    page.randomize_contents();
    submit(desc, e, page);
    wait_done(e, 100_000);
    check_raw_page(desc, page);
    desc.opcode = OPC_READ;
    submit(desc, e);
    submit(make_desc(OPC_READ_ID, CH, CE, 0), e);
    wait_quiet(100_000);
    hit("ce_enabled_again");

    // commands accepted before the disable run as usual
    tb_top.phy_times[CH].t_bers = 20_000;
    start_log(CH, CE);
    submit(make_desc(OPC_ERASE, CH, CE, 0, 40), running);
    wait_lun_kind(CH, CE, 0, KIND_ERASE, 20_000);
    first_slot = sq_tail;
    for (int n = 0; n < 3; n++) begin
      submit(make_desc(OPC_READ, CH, CE, 0, 30, 0, 9), e, null, 0, 1'b0);
      queued.push_back(e);
    end
    doorbell();
    wait_fetched(first_slot, queued[$].desc.cid);
    clocks(200);
    set_ce_enable(CH, ENABLED);
    disabled_at = tb_top.cycle;
    ce_watch_start(CH, CE);
    submit(make_desc(OPC_READ, CH, CE, 1, 30, 0, 9, 1'b1), e);
    wait_done(e, 20_000);
    check(e.got_status == ST_INVALID,
          $sformatf("read to ch %0d ce %0d disabled with commands queued completed %s, expected INVALID", CH, CE,
                    status_name(e.got_status)));
    clocks(40_000);
    ce_watch_stop();
    note($sformatf("ch %0d ce %0d: chip enable asserted in %0d clocks while disabled with commands queued", CH, CE,
                   ce_watch_low));
    queued.push_front(running);
    foreach (queued[i]) begin
      done_disabled.push_back(queued[i].completed);
      if (queued[i].completed) begin
        note($sformatf("cid %0d opcode %0d completed %s %0d clocks after the disable", queued[i].desc.cid,
                       queued[i].desc.opcode, status_name(queued[i].got_status), queued[i].completed_cycle - disabled_at));
      end else begin
        fail($sformatf("cid %0d opcode %0d had not completed %0d clocks after its ce was disabled",
                       queued[i].desc.cid, queued[i].desc.opcode, tb_top.cycle - disabled_at));
      end
    end
    set_ce_enable(CH, 8'hFF);
    foreach (queued[i]) begin
      if (done_disabled[i]) continue;
      wait_done(queued[i], 200_000);
      note($sformatf("cid %0d opcode %0d completed %s %0d clocks after the disable", queued[i].desc.cid,
                     queued[i].desc.opcode, status_name(queued[i].got_status), queued[i].completed_cycle - disabled_at));
    end
    hit("ce_disabled_with_queue");

    // the ce runs normally afterwards
    tb_top.phy_times[CH].t_bers = 3000;
    for (int lun = 0; lun < 2; lun++) begin
      desc = kept_desc[lun];
      desc.opcode = OPC_READ;
      submit(desc, e);
    end
    wait_quiet(200_000);
    check_ring_idle();
    check_error_counts();
  endtask

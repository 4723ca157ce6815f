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

  // wait until SQ_HEAD has passed the descriptors from slot first up to the one with command id last
  static task wait_fetched(int unsigned first, int unsigned last, int unsigned limit = 200_000);
    logic [31:0] head;
    int unsigned span = 0;
    longint unsigned start = tb_top.cycle;
    // the ring holds no slot twice, so the last command's slot is found from the tail
    for (int unsigned slot = first; slot != sq_tail; slot = (slot + 1) % sq_entries) begin
      span++;
      if (host_mem.read_dword(SQ_BASE + slot * SQ_ENTRY_BYTES + 4) % 65536 == last) break;
    end
    do begin
      reg_read(REG_SQ_HEAD, head);
      if ((head[14:0] + sq_entries - first) % sq_entries >= span) break;
      clocks(64);
    end while (tb_top.cycle - start < limit);
    check((head[14:0] + sq_entries - first) % sq_entries >= span,
          $sformatf("SQ_HEAD %0d has not passed slot %0d after %0d clocks", head[14:0], (first + span - 1) % sq_entries,
                    limit));
  endtask

  // offline with 40 commands queued on four luns
  static task offline_with_queue(int unsigned ch);
    pnf_expect queued[$];
    pnf_expect late[$];
    pnf_expect e;
    longint unsigned offline_at;
    int unsigned first_slot;
    int unsigned ran_before = 0;
    int unsigned ran = 0;
    int unsigned aborted = 0;
    int unsigned confirms = 0;
    logic [31:0] status;

    for (int lun = 0; lun < 4; lun++) program_page(ch, lun / 2, lun % 2, 40, 0, 9, lun % 2);
    tb_top.phy_times[ch].t_r = 4000;
    tb_top.phy_times[ch].t_prog = 4000;
    start_log(ch, 0);
    start_log(ch, 1);

    first_slot = sq_tail;
    for (int n = 0; n < 40; n++) begin
      int unsigned lun = n % 4;
      if (n % 3 == 0) submit(make_desc(OPC_PROGRAM, ch, lun / 2, lun % 2, 41 + n, 0, 9), e, null, 0, 1'b0);
      else submit(make_desc(OPC_READ, ch, lun / 2, lun % 2, 40, 0, 9, lun % 2), e, null, 0, 1'b0);
      e.allow(ST_ABORTED);
      queued.push_back(e);
    end
    doorbell();

    // every descriptor must have passed intake, which takes long under the memory back-pressure of the
    // other channels' cases
    wait_fetched(first_slot, queued[$].desc.cid);
    clocks(200);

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
      else if (queued[i].completed_cycle <= offline_at) ran_before++;
      else ran++;
    end
    for (int ce = 0; ce < 2; ce++) confirms += confirms_since(ch, ce, offline_at);
    foreach (queued[i]) begin
      if (queued[i].got_status != ST_ABORTED && queued[i].completed_cycle > offline_at) begin
        note($sformatf("ch %0d: cid %0d (opcode %0d ce %0d lun %0d block %0d) ran past the offline write and completed %s at %0d",
                       ch, queued[i].desc.cid, queued[i].desc.opcode, queued[i].desc.ce, queued[i].desc.lun,
                       queued[i].desc.block, status_name(queued[i].got_status), queued[i].completed_cycle));
      end
    end
    for (int ce = 0; ce < 2; ce++) begin
      foreach (tb_top.targets[ch][ce].events[i]) begin
        if (tb_top.targets[ch][ce].events[i].cmd inside {8'h30, 8'h10, 8'hD0}) begin
          note($sformatf("ch %0d ce %0d lun %0d: array command %02h at %0d", ch, ce, tb_top.targets[ch][ce].events[i].lun,
                         tb_top.targets[ch][ce].events[i].cmd, tb_top.targets[ch][ce].events[i].at));
        end
      end
    end
    note($sformatf("ch %0d offline: %0d commands done before, %0d ran after the offline write, %0d aborted, %0d array operations after it",
                   ch, ran_before, ran, aborted, confirms));
    check(aborted != 0, $sformatf("ch %0d: no queued command was left to abort at the offline write", ch));

    // an aborted command behind a running one to the same block completes after it
    foreach (queued[i]) begin
      if (queued[i].got_status != ST_ABORTED) continue;
      foreach (queued[j]) begin
        if (queued[j].got_status == ST_ABORTED || queued[j].seq > queued[i].seq ||
            queued[j].desc.ce != queued[i].desc.ce || queued[j].desc.lun != queued[i].desc.lun ||
            queued[j].desc.block != queued[i].desc.block) continue;
        check(queued[i].completed_cycle >= queued[j].completed_cycle,
              $sformatf("ch %0d ce %0d lun %0d block %0d: aborted cid %0d completed at %0d, before cid %0d, which ran ahead of it and completed at %0d (offline at %0d)",
                        ch, queued[i].desc.ce, queued[i].desc.lun, queued[i].desc.block, queued[i].desc.cid,
                        queued[i].completed_cycle, queued[j].desc.cid, queued[j].completed_cycle, offline_at));
      end
    end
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

  // data beats of one host buffer asked for and returned on the AXI read channels
  static longint unsigned abort_watch_base;
  static int unsigned abort_beats_asked;
  static int unsigned abort_beats_back;
  static bit abort_watch_on;

  static task abort_watch_reads();
    int unsigned pending [int unsigned][$];
    bit mine [int unsigned][$];
    while (abort_watch_on) begin
      @(posedge tb_top.clk);
      if (tb_top.m_axi_arvalid && tb_top.m_axi_arready) begin
        bit inside_buffer = tb_top.m_axi_araddr >= abort_watch_base &&
                            tb_top.m_axi_araddr < abort_watch_base + PAGE_DATA_BYTES;
        pending[tb_top.m_axi_arid].push_back(tb_top.m_axi_arlen + 1);
        mine[tb_top.m_axi_arid].push_back(inside_buffer);
        if (inside_buffer) abort_beats_asked += tb_top.m_axi_arlen + 1;
      end
      if (tb_top.m_axi_rvalid && tb_top.m_axi_rready && pending.exists(tb_top.m_axi_rid) &&
          pending[tb_top.m_axi_rid].size() != 0) begin
        if (mine[tb_top.m_axi_rid][0]) abort_beats_back++;
        pending[tb_top.m_axi_rid][0] = pending[tb_top.m_axi_rid][0] - 1;
        if (pending[tb_top.m_axi_rid][0] == 0) begin
          void'(pending[tb_top.m_axi_rid].pop_front());
          void'(mine[tb_top.m_axi_rid].pop_front());
        end
      end
    end
  endtask

  // abort of a channel whose staged program still has AXI reads outstanding
  static task abort_staged(int unsigned ch);
    pnf_expect staged;
    pnf_expect queued[$];
    pnf_expect e;
    pnf_ref_page page;
    pnf_desc_t desc;
    int unsigned waited = 0;
    int unsigned aborted = 0;

    program_page(ch, 0, 1, 60, 0, 9);

    // a long erase holds the CE mate, so that reads and erases queue behind it without a buffer
    tb_top.phy_times[ch].t_bers = 60_000;
    submit(make_desc(OPC_ERASE, ch, 0, 1, 59), e);
    queued.push_back(e);
    wait_lun_kind(ch, 0, 1, KIND_ERASE);

    // the queue ahead of the program under one doorbell, so that it has passed intake when staging starts
    for (int n = 0; n < 6; n++) begin
      if (n % 2 == 0) submit(make_desc(OPC_READ, ch, 0, 1, 60, 0, 9), e, null, 0, 1'b0);
      else submit(make_desc(OPC_ERASE, ch, 0, 1, 62 + n), e, null, 0, 1'b0);
      e.allow(ST_ABORTED);
      queued.push_back(e);
    end
    submit(make_desc(OPC_PROGRAM, ch, 0, 0, 61, 0, 9), staged, null, 0, 1'b0);
    abort_watch_base = buffer_of(staged.desc.cid);
    abort_beats_asked = 0;
    abort_beats_back = 0;
    abort_watch_on = 1'b1;
    fork
      abort_watch_reads();
    join_none
    doorbell();

    // abort while the staging reads are still coming back
    while (abort_beats_asked == 0 && waited < 100_000) begin
      clocks(1);
      waited++;
    end
    check(waited < 100_000, $sformatf("ch %0d: the program was never staged", ch));
    only(staged, ST_ABORTED);
    reg_write(ch_reg(ch, CH_ABORT), 32'h1);
    note($sformatf("ch %0d abort: %0d of %0d staging beats asked for and %0d returned at the abort", ch,
                   abort_beats_asked, PAGE_DATA_BYTES / HOST_WORD_BYTES, abort_beats_back));
    check(abort_beats_back < abort_beats_asked || abort_beats_asked < PAGE_DATA_BYTES / HOST_WORD_BYTES,
          $sformatf("ch %0d: the staging reads had all returned before the abort", ch));
    hit("abort_with_staged_program");
    wait_sweep_done(ch);
    wait_done(staged, 200_000);
    foreach (queued[i]) wait_done(queued[i], 200_000);
    abort_watch_on = 1'b0;
    tb_top.phy_times[ch].t_bers = 3000;
    check(queued[0].got_status == ST_SUCCESS, $sformatf("ch %0d: the running erase completed %s", ch,
                                                        status_name(queued[0].got_status)));
    foreach (queued[i]) if (queued[i].got_status == ST_ABORTED) aborted++;
    note($sformatf("ch %0d abort: %0d of %0d queued commands aborted", ch, aborted, queued.size() - 1));
    check(aborted != 0, $sformatf("ch %0d: no queued command was left to abort", ch));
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

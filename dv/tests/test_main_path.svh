  // program, read back, erase, read id and status on one channel
  static task main_path_channel(int unsigned ch);
    int unsigned ce = ch;
    int unsigned lun = ch % 2;
    int unsigned block = 20 + 3 * ch;
    pnf_expect e;
    pnf_expect programs[4];
    pnf_ref_page pages[4];

    run_and_wait(make_desc(OPC_ERASE, ch, ce, lun, block), e);

    // pages 0 and 2 direct, 1 and 3 through SG lists; 2 and 3 scrambled
    for (int p = 0; p < 4; p++) begin
      pages[p] = new();
      pages[p].randomize_contents();
      submit(make_desc(OPC_PROGRAM, ch, ce, lun, block, p, 9, p >= 2), programs[p], pages[p],
             (p % 2) ? 1 + $urandom_range(31) : 0);
      wait_done(programs[p]);
      if (programs[p].completed) check_raw_page(programs[p].desc, pages[p]);
    end

    // read back with the other buffer kind
    for (int p = 0; p < 4; p++) begin
      run_and_wait(make_desc(OPC_READ, ch, ce, lun, block, p, 9, p >= 2), e, (p % 2) ? 0 : 1 + $urandom_range(31));
    end

    if (ch == 1) main_path_bypass(ch, ce, lun, block);
    run_and_wait(make_desc(OPC_READ_ID, ch, ce, lun), e);
    run_and_wait(make_desc(OPC_READ_STATUS, ch, ce, lun), e);
    run_and_wait(make_desc(OPC_ERASE, ch, ce, lun, block), e);
    check(!tb_top.targets[ch][ce].page_written(lun, row_of(lun, block, 0)),
          $sformatf("block %0d of ch %0d ce %0d lun %0d is erased in the array", block, ch, ce, lun));
  endtask

  // a read passes a program queued ahead of it to another block of its lun
  static task main_path_bypass(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect running;
    pnf_expect queued;
    pnf_expect read;
    tb_top.phy_times[ch].t_prog = 20_000;
    submit(make_desc(OPC_PROGRAM, ch, ce, lun, block + 1, 0, 9), running);
    wait_lun_kind(ch, ce, lun, KIND_PROGRAM);
    submit(make_desc(OPC_PROGRAM, ch, ce, lun, block + 2, 0, 9), queued);
    submit(make_desc(OPC_READ, ch, ce, lun, block, 0, 9), read);
    wait_done(read);
    wait_done(queued);
    wait_done(running);
    check(read.completed_cycle < queued.completed_cycle,
          $sformatf("ch %0d ce %0d lun %0d: the read completed after the program to another block queued ahead of it",
                    ch, ce, lun));
    tb_top.phy_times[ch].t_prog = 3000;
  endtask

  static task run_and_wait(pnf_desc_t desc, output pnf_expect e, input int unsigned sg_count = 0);
    submit(desc, e, null, sg_count);
    wait_done(e);
  endtask

  static task test_main_path();
    hold_reset();
    set_nand_times(2000, 3000, 6000);
    bring_up();
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            main_path_channel(channel);
          join_none
        end
        wait fork;
      end
    join
    wait_quiet(100_000);
    check_ring_idle();
  endtask

  // DR-1: a read posted right behind a program to the same block returns the program's data
  static task review_same_block(int unsigned ch, int unsigned gaps[$]);
    int unsigned page = 0;
    foreach (gaps[i]) begin
      pnf_expect program_entry;
      pnf_expect read;
      pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, 1, 0, 60 + ch, page, 9, i % 2);
      submit(desc, program_entry, null, 0, gaps[i] != 0);
      if (gaps[i] > 1) clocks(gaps[i] - 1);
      desc.opcode = OPC_READ;
      submit(desc, read);
      wait_done(read);
      wait_done(program_entry);
      page++;
    end
  endtask

  // DR-2: reads and programs interleaved on both luns of one CE, data-out preempted
  static task review_shared_ce(int unsigned ch);
    pnf_expect e;
    pnf_expect last[$];
    for (int lun = 0; lun < 2; lun++) begin
      for (int page = 0; page < 3; page++) begin
        submit(make_desc(OPC_PROGRAM, ch, 0, lun, 70, page, 9, page == 1), e);
        last.push_back(e);
      end
    end
    foreach (last[i]) wait_done(last[i]);
    last.delete();
    for (int n = 0; n < 12; n++) begin
      int unsigned lun = n % 2;
      int unsigned page = (n / 2) % 3;
      if (n % 4 == 3) submit(make_desc(OPC_PROGRAM, ch, 0, lun, 71, n, 9), e);
      else submit(make_desc(OPC_READ, ch, 0, lun, 70, page, 9, page == 1), e, null, (n % 3 == 0) ? 4 : 0);
      last.push_back(e);
    end
    foreach (last[i]) wait_done(last[i]);
  endtask

  // DR-3: a read on a CE whose other lun is programming, so ready comes from 78h polls
  static task review_poll_path(int unsigned ch);
    pnf_expect first;
    pnf_expect long_program;
    pnf_expect read;
    submit(make_desc(OPC_PROGRAM, ch, 2, 0, 80, 0, 9), first);
    wait_done(first);
    tb_top.phy_times[ch].t_prog = 40_000;
    tb_top.phy_times[ch].t_r = 3000;
    submit(make_desc(OPC_PROGRAM, ch, 2, 1, 81, 0, 9), long_program);
    clocks(12_000);
    submit(make_desc(OPC_READ, ch, 2, 0, 80, 0, 9), read);
    wait_done(read, 100_000);
    check(read.completed && !long_program.completed,
          $sformatf("ch %0d: read on lun 0 completed while lun 1 of the same CE was still programming", ch));
    wait_done(long_program, 200_000);
  endtask

  static task test_review();
    hold_reset();
    set_nand_times(1000, 1000, 3000);
    bring_up();
    fork
      begin
        fork
          review_same_block(0, '{0, 1, 2});
          review_same_block(1, '{3, 5, 8});
          review_same_block(2, '{16, 40, 300});
          review_same_block(3, '{1000, 2500, 6000});
          review_shared_ce(4);
          review_shared_ce(5);
          review_poll_path(6);
          review_poll_path(7);
        join
      end
    join
    wait_quiet(200_000);
    check_ring_idle();
  endtask

  static task submit_wait(pnf_desc_t desc, output pnf_expect e);
    submit(desc, e);
    wait_done(e, 300_000);
  endtask

  // program fail, erase fail and write protect, each counted or not in ERR_COUNT
  static task status_fails(int unsigned ch, int unsigned ce);
    pnf_expect e;
    pnf_desc_t desc;
    pnf_fault fault;

    desc = make_desc(OPC_PROGRAM, ch, ce, 0, 100, 3, 9);
    tb_top.targets[ch][ce].fail_program(0, row_of(0, 100, 3));
    fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    fault.program_fail = 1'b1;
    submit_wait(desc, e);
    check(e.got_status == ST_PROGRAM_FAIL, $sformatf("ch %0d: program status %s, expected PROGRAM_FAIL", ch,
                                                     status_name(e.got_status)));

    desc = make_desc(OPC_ERASE, ch, ce, 1, 101, 0, 9);
    tb_top.targets[ch][ce].fail_erase(1, row_of(1, 101, 0));
    fault = ref_model.fault_at(pnf_ref_model::block_key(desc));
    fault.erase_fail = 1'b1;
    submit_wait(desc, e);
    check(e.got_status == ST_ERASE_FAIL, $sformatf("ch %0d: erase status %s, expected ERASE_FAIL", ch,
                                                   status_name(e.got_status)));

    // the lun goes on with good work after a fail
    program_page(ch, ce, 0, 102, 0, 9);
    desc = make_desc(OPC_READ, ch, ce, 0, 102, 0, 9);
    submit_wait(desc, e);
    submit_wait(make_desc(OPC_ERASE, ch, ce, 0, 102, 0, 9), e);
  endtask

  static task status_write_protect(int unsigned ch, int unsigned ce);
    pnf_expect e;
    pnf_expect waiting[$];
    program_page(ch, ce, 0, 110, 0, 9);
    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF02);
    ref_model.write_protect[ch] = 1'b1;
    submit(make_desc(OPC_PROGRAM, ch, ce, 0, 111, 0, 9), e);
    waiting.push_back(e);
    submit(make_desc(OPC_ERASE, ch, ce, 1, 112, 0, 9), e);
    waiting.push_back(e);
    submit(make_desc(OPC_READ_STATUS, ch, ce, 0), e);
    waiting.push_back(e);
    submit(make_desc(OPC_READ, ch, ce, 0, 110, 0, 9), e);
    waiting.push_back(e);
    foreach (waiting[i]) wait_done(waiting[i], 200_000);
    check(waiting[0].got_status == ST_WRITE_PROTECTED && waiting[1].got_status == ST_WRITE_PROTECTED,
          $sformatf("ch %0d: program and erase under WP gave %s and %s", ch, status_name(waiting[0].got_status),
                    status_name(waiting[1].got_status)));
    check(!tb_top.targets[ch][ce].page_written(0, row_of(0, 111, 0)),
          $sformatf("ch %0d: a program under WP reached the array", ch));

    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF00);
    ref_model.write_protect[ch] = 1'b0;
    program_page(ch, ce, 0, 111, 0, 9);
    submit_wait(make_desc(OPC_READ, ch, ce, 0, 111, 0, 9), e);
  endtask

  // an erase that never finishes times out under a shortened erase timeout, and the die is reset once
  static task status_timeout(int unsigned ch, int unsigned ce);
    pnf_expect e;
    pnf_desc_t desc;
    reg_write(ch_reg(ch, CH_COPY), 32'h1);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * TO_ERASE)), 20_000);
    commit_channel(ch);

    program_page(ch, ce, 1, 120, 0, 9);
    start_log(ch, ce);
    tb_top.targets[ch][ce].hang_next(1, KIND_ERASE);
    desc = make_desc(OPC_ERASE, ch, ce, 1, 121);
    submit(desc, e);
    only(e, ST_TIMEOUT);
    wait_done(e, 200_000);
    check(count_events(ch, ce, 8'hFF) == 1, $sformatf("ch %0d ce %0d: %0d FFh after the erase timeout, expected 1", ch,
                                                      ce, count_events(ch, ce, 8'hFF)));

    // the reset die takes new work, and the page programmed before it still reads back
    submit_wait(make_desc(OPC_READ, ch, ce, 1, 120, 0, 9), e);
    submit_wait(desc, e);
    check(e.got_status == ST_SUCCESS, $sformatf("ch %0d: erase after the timeout gave %s", ch,
                                                status_name(e.got_status)));
  endtask

  static task test_status();
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    read_epochs();
    fork
      status_timeout(7, 4);
      status_fails(3, 2);
      status_fails(6, 7);
      status_write_protect(4, 5);
      bystander_traffic(3, 4, 3);
      bystander_traffic(2, 1, 3);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

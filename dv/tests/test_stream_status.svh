  // program fail and erase fail, both counted in ERR_COUNT, then good work on the same lun
  static task stream_fails(int unsigned ch, int unsigned ce);
    pnf_expect e;
    pnf_desc_t desc;
    pnf_fault fault;

    desc = make_desc(OPC_PROGRAM, ch, ce, 0, 100, 3, 9);
    tb_stream_top.targets[ch][ce].fail_program(0, row_of(0, 100, 3));
    fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    fault.program_fail = 1'b1;
    run_wait(desc, e);
    check(e.got_status == ST_PROGRAM_FAIL, $sformatf("ch %0d: program status %s, expected PROGRAM_FAIL", ch,
                                                     status_name(e.got_status)));
    check(requested.exists(e.desc.cid), $sformatf("ch %0d: the failing program had no data request", ch));

    desc = make_desc(OPC_ERASE, ch, ce, 1, 101, 0, 9);
    tb_stream_top.targets[ch][ce].fail_erase(1, row_of(1, 101, 0));
    fault = ref_model.fault_at(pnf_ref_model::block_key(desc));
    fault.erase_fail = 1'b1;
    run_wait(desc, e);
    check(e.got_status == ST_ERASE_FAIL, $sformatf("ch %0d: erase status %s, expected ERASE_FAIL", ch,
                                                   status_name(e.got_status)));

    program_known(ch, ce, 0, 102, 0);
    run_wait(make_desc(OPC_READ, ch, ce, 0, 102, 0, 9), e);
    run_wait(make_desc(OPC_ERASE, ch, ce, 0, 102, 0, 9), e);
    hit("program_fail");
    hit("erase_fail");
  endtask

  // program and erase refused under write protect, reads and status reads still served
  static task stream_write_protect(int unsigned ch, int unsigned ce);
    pnf_expect e;
    pnf_expect waiting[$];
    program_known(ch, ce, 0, 110, 0);
    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_0F02);
    ref_model.write_protect[ch] = 1'b1;
    submit(make_desc(OPC_PROGRAM, ch, ce, 0, 111, 0, 9), e);
    waiting.push_back(e);
    submit(make_desc(OPC_ERASE, ch, ce, 1, 112, 0, 9), e);
    waiting.push_back(e);
    // FAIL (bit 0) is set when a refused program has reached the NAND first, so only bit 7 is judged
    submit(make_desc(OPC_READ_STATUS, ch, ce, 0), e);
    e.info_mask = 32'hFFFF_FFFE;
    waiting.push_back(e);
    submit(make_desc(OPC_READ, ch, ce, 0, 110, 0, 9), e);
    waiting.push_back(e);
    foreach (waiting[i]) wait_done(waiting[i], 200_000);
    check(waiting[0].got_status == ST_WRITE_PROTECTED && waiting[1].got_status == ST_WRITE_PROTECTED,
          $sformatf("ch %0d: program and erase under WP gave %s and %s", ch, status_name(waiting[0].got_status),
                    status_name(waiting[1].got_status)));
    check(!tb_stream_top.targets[ch][ce].page_written(0, row_of(0, 111, 0)),
          $sformatf("ch %0d: a program under WP reached the array", ch));

    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_0F00);
    ref_model.write_protect[ch] = 1'b0;
    program_known(ch, ce, 0, 111, 0);
    run_wait(make_desc(OPC_READ, ch, ce, 0, 111, 0, 9), e);
    hit("write_protect");
  endtask

  // an erase and a read that never finish time out under shortened timeouts, and the die is reset
  static task stream_timeouts(int unsigned ch, int unsigned ce);
    pnf_expect e;
    pnf_desc_t desc;
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    profile.timeout[TO_ERASE] = 20_000;
    profile.timeout[TO_READ] = 30_000;
    copy_bank(ch);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * TO_ERASE)), profile.timeout[TO_ERASE]);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * TO_READ)), profile.timeout[TO_READ]);
    commit_profile(ch, profile);

    program_known(ch, ce, 1, 120, 0);
    start_log(ch, ce);
    tb_stream_top.targets[ch][ce].hang_next(1, KIND_ERASE);
    desc = make_desc(OPC_ERASE, ch, ce, 1, 121);
    submit(desc, e);
    only(e, ST_TIMEOUT);
    wait_done(e, 200_000);

    // the die reset may follow the completion entry, so it is looked for in the next 5,000 clocks
    for (int n = 0; n < 5000 && count_events(ch, ce, 8'hFF) == 0; n++) clocks(1);
    note($sformatf("ch %0d ce %0d: erase completed TIMEOUT at %0d, %0d FFh on the bus by %0d", ch, ce,
                   e.completed_cycle, count_events(ch, ce, 8'hFF), tb_stream_top.cycle));
    run_wait(make_desc(OPC_READ, ch, ce, 1, 120, 0, 9), e);
    run_wait(desc, e);
    check(e.got_status == ST_SUCCESS, $sformatf("ch %0d: erase after the timeout gave %s", ch, status_name(e.got_status)));
    check(count_events(ch, ce, 8'hFF) == 1, $sformatf("ch %0d ce %0d: %0d FFh after the erase timeout, expected 1", ch,
                                                      ce, count_events(ch, ce, 8'hFF)));

    // a read that hangs sends no metadata packet, then the same page reads back
    program_known(ch, ce, 0, 122, 0, 6, 1'b1);
    desc = make_desc(OPC_READ, ch, ce, 0, 122, 0, 6, 1'b1);
    tb_stream_top.targets[ch][ce].hang_next(0, KIND_READ);
    submit(desc, e);
    only(e, ST_TIMEOUT);
    e.resolve_at_completion = 1'b0;
    wait_done(e, 200_000);
    run_wait(desc, e);
    tb_stream_top.targets[ch][ce].log_events = 1'b0;
    hit("timeout_erase");
    hit("timeout_read");
  endtask

  // slots beyond t with no retry table: no packet for them, the rest corrected and sent
  static task stream_uncorrectable(int unsigned ch, int unsigned ce);
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_READ, ch, ce, 1, 130, 2, 4, 1'b1);
    pnf_nand_error_spec spec = new(0);
    pnf_fault fault;
    program_known(ch, ce, 1, 130, 2, 4, 1'b1);
    fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    foreach (spec.base[k]) begin
      spec.base[k] = (k == 3 || k == 9) ? 200 : 20;
      fault.bit_errors[k] = spec.base[k];
    end
    spec.floor_errors = 4096;
    fault.has_errors = 1'b1;
    tb_stream_top.targets[ch][ce].set_errors(1, row_of(1, 130, 2), spec);
    run_wait(desc, e);
    check(e.got_status == ST_UNCORRECTABLE, $sformatf("ch %0d: read with two slots past t gave %s", ch,
                                                      status_name(e.got_status)));
    check(e.fail_map == 16'h0208, $sformatf("ch %0d: reference model fail_map %04h, the case was built for 0208", ch,
                                            e.fail_map));
    clear_errors(desc);
    run_wait(desc, e);
    hit("uncorrectable_slots");
  endtask

  static task test_stream_status();
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    rdata_stall_pct = 30;
    cmpl_stall_pct = 30;
    wdata_gap_pct = 10;
    bring_up();
    read_epochs();
    fork
      stream_fails(0, 2);
      stream_write_protect(1, 1);
      stream_timeouts(2, 3);
      stream_uncorrectable(3, 0);
      bystander_traffic(0, 1, 3);
      bystander_traffic(3, 2, 3);
    join
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

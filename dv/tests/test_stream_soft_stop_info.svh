  // retry and soft tables of the ring build's soft tests, with the read timeout given to the bank and
  // the phy model
  static task sssi_bank(int unsigned ch, bit short_timeout);
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    bit [7:0] offsets[$];
    if (short_timeout) profile.timeout[TO_READ] = 24'(SSI_READ_TIMEOUT);
    for (int ce = 0; ce < 2; ce++) begin
      no_suspension(ch, ce);
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, 7, 8'h00, 8'hF0);
        offsets[0] = SOFT_ENTRY0;
        load_retry_table(ch, ce, lun, offsets);
        for (int k = 0; k < 8; k++) reg_write(shadow_reg(ch, BANK_SOFT + 20'(32 * (2 * ce + lun) + 4 * k)), k);
      end
    end
    set_retry_length(ch, SSI_RETRY_LEN);
    reg_write(shadow_reg(ch, BANK_LDPC_CFG), SSI_LDPC_CFG);
    reg_write(shadow_reg(ch, BANK_SOFT_MAG), SOFT_MAG_RESET);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * TO_READ)), profile.timeout[TO_READ]);
    commit_profile(ch, profile);
  endtask

  // the offset write of soft step k follows the retry steps and carries k
  static task sssi_wait_soft_step(int unsigned ch, int unsigned step, string what, int unsigned limit = 400_000);
    pnf_nand_event_t found[$];
    longint unsigned start = tb_stream_top.cycle;
    do begin
      clocks(1);
      offset_writes(ch, 0, found);
    end while (found.size() <= SSI_RETRY_LEN + step && tb_stream_top.cycle - start < limit);
    check(found.size() > SSI_RETRY_LEN + step && found[SSI_RETRY_LEN + step].value[7:0] == 8'(step),
          $sformatf("%s: soft step %0d never wrote its offset", what, step));
  endtask

  static task sssi_run(ssi_case_t c, int unsigned index);
    soft_kind_e kinds[SLOTS_PER_PAGE];
    int unsigned ch = index % NUM_CH;
    pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, 0, 0, 30 + index, 0, ECC_LDPC, 1'b1);
    pnf_expect e;
    pnf_expect reset;
    string what = ssi_name(c, ch);
    int unsigned first;

    sssi_bank(ch, !c.by_reset);
    run_wait(desc, e);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: LDPC program gave %s", what, status_name(e.got_status)));
    if (e.got_status == ST_SUCCESS) ldpc_record_program(desc);
    desc.opcode = OPC_READ;
    soft_kinds(kinds, SSI_FAILING);
    soft_inject(desc, kinds);
    start_log(ch, 0);
    first = pnf_ldpc_job_pkg::pnf_ldpc_jobs::next_number();
    submit(desc, e);
    e.resolve_at_completion = 1'b0;
    e.status_mask = '0;
    e.allow(c.by_reset ? ST_ABORTED_BY_RESET : ST_TIMEOUT);

    if (c.in_soft) sssi_wait_soft_step(ch, c.step, what);
    else wait_offset_writes(ch, 0, c.step);
    if (c.by_reset) submit(make_desc(OPC_RESET_LUN, ch, 0, 0), reset);
    else tb_stream_top.targets[ch][0].hang_next(0, KIND_READ);
    wait_done(e, 400_000);
    if (c.by_reset) begin
      wait_done(reset, 400_000);
      check(reset.got_status == ST_SUCCESS, $sformatf("%s: RESET_LUN ended %s", what, status_name(reset.got_status)));
    end
    ssi_check(c, ch, first, completion_of(e.desc.cid), what);

    // entry 0 back on the lun, then the page reads clean
    begin
      longint unsigned start = tb_stream_top.cycle;
      while (tb_stream_top.targets[ch][0].lun[0].features[READ_OFFSET_FEATURE][7:0] != SOFT_ENTRY0 &&
             tb_stream_top.cycle - start < 200_000) clocks(16);
      check(tb_stream_top.targets[ch][0].lun[0].features[READ_OFFSET_FEATURE][7:0] == SOFT_ENTRY0,
            $sformatf("%s: the lun's read offset is not entry 0 after the stop", what));
    end
    tb_stream_top.targets[ch][0].log_events = 1'b0;
    clear_errors(desc);
    run_wait(desc, e);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: read of the page after the stop ended %s", what,
                                                status_name(e.got_status)));
  endtask

  static task test_stream_soft_stop_info();
    ssi_case_t cases[$];
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    soft_require();
    read_epochs();
    cqe_record = 1'b1;
    ssi_cases(cases);
    foreach (cases[i]) sssi_run(cases[i], i);
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

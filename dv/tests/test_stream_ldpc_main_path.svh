  // ldpc program, read back clean, with errors and at the design load, on every channel

  static task stream_ldpc_channel(int unsigned ch);
    int unsigned ce = (ch + 1) % NUM_CE;
    int unsigned lun = ch % 2;
    int unsigned block = 20 + ch;
    pnf_desc_t descs[3];
    pnf_expect e;

    run_wait(make_desc(OPC_ERASE, ch, ce, lun, block), e);
    for (int p = 0; p < 3; p++) begin
      descs[p] = make_desc(OPC_PROGRAM, ch, ce, lun, block, p, ECC_LDPC, p == 1);
      run_wait(descs[p], e);
      check(e.got_status == ST_SUCCESS, $sformatf("ch %0d page %0d: LDPC program gave %s", ch, p,
                                                  status_name(e.got_status)));
      if (e.got_status == ST_SUCCESS) ldpc_record_program(descs[p]);
      descs[p].opcode = OPC_READ;
    end

    for (int p = 0; p < 3; p++) begin
      run_wait(descs[p], e);
      check(e.got_status == ST_SUCCESS, $sformatf("ch %0d page %0d: clean LDPC read gave %s", ch, p,
                                                  status_name(e.got_status)));
    end

    for (int p = 0; p < 2; p++) begin
      int unsigned counts[SLOTS_PER_PAGE];
      foreach (counts[k]) counts[k] = $urandom_range(LDPC_SURE_ERRORS);
      counts[(3 * ch + p) % SLOTS_PER_PAGE] = LDPC_SURE_ERRORS;
      ldpc_inject_counts(descs[p], counts);
      run_wait(descs[p], e);
      check(e.got_status == ST_SUCCESS, $sformatf("ch %0d page %0d: LDPC read with errors gave %s", ch, p,
                                                  status_name(e.got_status)));
    end

    inject_random_errors(descs[2], LDPC_DESIGN_ERRORS, 32'h57E4_0000 + ch);
    run_wait(descs[2], e);
    note($sformatf("ch %0d: read at the design load gave %s", ch, status_name(e.got_status)));

    run_wait(make_desc(OPC_READ_ID, ch, ce, lun), e);
    run_wait(make_desc(OPC_READ_STATUS, ch, ce, lun), e);
    run_wait(make_desc(OPC_ERASE, ch, ce, lun, block), e);
  endtask

  static task test_stream_ldpc_main_path();
    hold_reset();
    set_nand_times(3000, 6000, 12_000);
    rdata_stall_pct = 10;
    cmpl_stall_pct = 10;
    bring_up();
    ldpc_require();
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            stream_ldpc_channel(channel);
          join_none
        end
        wait fork;
      end
    join
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

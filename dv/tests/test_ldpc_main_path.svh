  // ldpc program, read back clean and with errors, read id, status and erase on one channel
  static task ldpc_main_channel(int unsigned ch);
    int unsigned ce = (ch + 3) % NUM_CE;
    int unsigned lun = (ch + 1) % 2;
    int unsigned block = 40 + 3 * ch;
    pnf_expect e;
    pnf_expect programs[4];
    pnf_desc_t descs[4];

    submit(make_desc(OPC_ERASE, ch, ce, lun, block), e);
    wait_done(e);

    // pages 0 and 2 direct, 1 and 3 through SG lists, 2 and 3 scrambled
    for (int p = 0; p < 4; p++) begin
      descs[p] = make_desc(OPC_PROGRAM, ch, ce, lun, block, p, ECC_LDPC, p >= 2);
      ldpc_program(descs[p], programs[p], null, (p % 2) ? 1 + $urandom_range(31) : 0);
      descs[p].opcode = OPC_READ;
    end

    // clean reads, one slot each costs one iteration
    for (int p = 0; p < 4; p++) begin
      submit(descs[p], e, null, (p % 2) ? 0 : 1 + $urandom_range(31));
      ldpc_alone(e);
      wait_done(e);
      check(e.got_status == ST_SUCCESS, $sformatf("ch %0d page %0d: clean LDPC read gave %s", ch, p,
                                                  status_name(e.got_status)));
      hit("ldpc_read_clean");
    end

    // up to the sure count of errors in every slot, exactly that count in one
    for (int p = 0; p < 4; p++) begin
      int unsigned counts[SLOTS_PER_PAGE];
      foreach (counts[k]) counts[k] = $urandom_range(LDPC_SURE_ERRORS);
      counts[(ch + p) % SLOTS_PER_PAGE] = LDPC_SURE_ERRORS;
      inject_errors(descs[p], counts);
      submit(descs[p], e);
      ldpc_alone(e);
      wait_done(e);
      check(e.got_status == ST_SUCCESS && e.max_corrected == LDPC_SURE_ERRORS,
            $sformatf("ch %0d page %0d: LDPC read with errors gave %s, expected SUCCESS with %0d corrected", ch, p,
                      status_name(e.got_status), LDPC_SURE_ERRORS));
      hit("ldpc_read_corrected");
    end

    // the design load, each slot's outcome from the bit-exact model
    inject_random_errors(descs[3], LDPC_DESIGN_ERRORS, 32'h5EED_0000 + ch);
    submit(descs[3], e);
    ldpc_alone(e);
    wait_done(e);
    note($sformatf("ch %0d: read at the design load gave %s, fail map %04h", ch, status_name(e.got_status),
                   e.fail_map));
    for (int p = 0; p < 4; p++) inject_errors(descs[p], '{default: 0});
    ref_model.fault_at(pnf_ref_model::page_key(descs[3])).uncertain = '0;

    submit(make_desc(OPC_READ_ID, ch, ce, lun), e);
    wait_done(e);
    submit(make_desc(OPC_READ_STATUS, ch, ce, lun), e);
    wait_done(e);
    submit(make_desc(OPC_ERASE, ch, ce, lun, block), e);
    wait_done(e);
    check(!tb_top.targets[ch][ce].page_written(lun, row_of(lun, block, 0)),
          $sformatf("block %0d of ch %0d ce %0d lun %0d is erased in the array", block, ch, ce, lun));
  endtask

  static task test_ldpc_main_path();
    hold_reset();
    set_nand_times(2000, 3000, 6000);
    bring_up();
    ldpc_require();
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            ldpc_main_channel(channel);
          join_none
        end
        wait fork;
      end
    join
    wait_quiet(100_000);
    check_error_counts();
    check_ring_idle();
  endtask

  localparam int unsigned SRS_CH = 2;

  // commit of new retry tables while a loop is in its fifth step; the loop keeps its own bank
  static task test_stream_retry_swap();
    int unsigned counts[SLOTS_PER_PAGE];
    bit [7:0] offsets[$];
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_READ, SRS_CH, 0, 0, 20, 0, 9);
    pnf_nand_event_t found[$];
    int unsigned old_epoch;
    int unsigned old_bank;
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    rdata_stall_pct = 30;
    cmpl_stall_pct = 30;
    bring_up();
    read_epochs();

    // first tables: offsets 10h * k, nine steps
    for (int ce = 0; ce < 2; ce++) begin
      no_suspension(SRS_CH, ce);
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, 9);
        load_retry_table(SRS_CH, ce, lun, offsets);
      end
    end
    set_retry_length(SRS_CH, 9);
    commit_channel(SRS_CH);
    side_traffic_start(SRS_CH);

    program_known(SRS_CH, 0, 0, 20, 0);
    program_known(SRS_CH, 1, 0, 21, 0);

    // the new table goes into the shadow bank before the loop starts
    ladder(offsets, 9, 8'h80, 8'h08);
    load_retry_table(SRS_CH, 0, 0, offsets);
    load_retry_table(SRS_CH, 1, 0, offsets);
    set_retry_length(SRS_CH, 9);

    slot_counts(counts, 10, 16'h1010, 220);
    inject_retry_errors(desc, counts, 8'h70, 2, 8);
    start_log(SRS_CH, 0);
    old_epoch = channel_epoch[SRS_CH];
    old_bank = ref_model.read_bank[SRS_CH];
    submit(desc, e);
    wait_offset_writes(SRS_CH, 0, 5);
    commit_channel(SRS_CH);
    offset_writes(SRS_CH, 0, found);
    check(found.size() == 5, $sformatf("swap case: commit landed after %0d feature writes, expected in step 5",
                                       found.size()));
    note($sformatf("ch %0d: committed epoch %0d during retry step 5", SRS_CH, channel_epoch[SRS_CH]));
    hit("commit_in_retry_step_5");

    // the old bank is now the shadow bank and busy until the loop ends, so its table cannot change
    reg_expect(ch_reg(SRS_CH, CH_STATUS), 32'h1 << CH_STATUS_SHADOW_BUSY, 32'h1 << CH_STATUS_SHADOW_BUSY,
               "CH_STATUS.SHADOW_BUSY in the loop across the commit");
    reg_write(shadow_reg(SRS_CH, BANK_RETRY + 20'(4 * 6)), 32'h0000_00EE, RESP_SLVERR);
    wait_done(e, 600_000);
    check(e.retry_steps == 7, $sformatf("swap case: reference model predicts step %0d, expected 7", e.retry_steps));
    check(e.got_status == ST_SUCCESS, $sformatf("swap case: the loop completed %s", status_name(e.got_status)));
    check_offset_writes(SRS_CH, 0, 0, old_bank, old_epoch, 7, "loop across a commit");
    clear_errors(desc);

    // a loop that starts after the commit uses the new table
    desc = make_desc(OPC_READ, SRS_CH, 1, 0, 21, 0, 9);
    slot_counts(counts, 10, 16'h0101, 220);
    inject_retry_errors(desc, counts, 8'h98, 2, 9);
    start_log(SRS_CH, 1);
    run_wait(desc, e, 600_000);
    check(e.retry_steps == 3, $sformatf("new table: reference model predicts step %0d, expected 3", e.retry_steps));
    check(e.got_status == ST_SUCCESS, $sformatf("new table: the loop completed %s", status_name(e.got_status)));
    check_offset_writes(SRS_CH, 1, 0, channel_epoch[SRS_CH] % 2, channel_epoch[SRS_CH], 3, "loop after the commit");
    clear_errors(desc);

    side_traffic_stop();
    wait_quiet();
    check_error_counts();
    check_tags_free();
  endtask

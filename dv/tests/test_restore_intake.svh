  localparam longint unsigned INTAKE_RESTORE_BUSY = 30_000;
  localparam int unsigned INTAKE_SAMPLES = 4;
  localparam int unsigned INTAKE_MARGIN = 300;
  localparam int unsigned INTAKE_CH = 3;

  // clocks from the doorbell of a READ_ID to its 90h on the bus
  static task intake_sample(int unsigned ch, int unsigned ce, output longint unsigned wait_clocks,
                            output longint unsigned rung_at);
    pnf_expect e;
    int unsigned earlier = tb_top.targets[ch][ce].cmd_count[8'h90];
    longint unsigned rung;
    submit(make_desc(OPC_READ_ID, ch, ce, 0), e, null, 0, 1'b0);
    rung = tb_top.cycle;
    rung_at = model_now(ch);
    fork
      doorbell();
    join_none
    while (tb_top.targets[ch][ce].cmd_count[8'h90] == earlier && tb_top.cycle - rung < 200_000) clocks(1);
    wait_clocks = tb_top.cycle - rung;
    wait_done(e, 50_000);
  endtask

  static function string intake_figures(const ref longint unsigned samples[$], output longint unsigned worst);
    longint unsigned total = 0;
    worst = 0;
    foreach (samples[i]) begin
      total += samples[i];
      if (samples[i] > worst) worst = samples[i];
    end
    return $sformatf("mean %0d worst %0d clocks", samples.size() == 0 ? 0 : total / samples.size(), worst);
  endfunction

  // READ_ID commands to an idle channel, first with nothing else running, then while a read's
  // restore on channel 0 waits out a long feature busy time
  static task test_restore_intake();
    int unsigned counts[SLOTS_PER_PAGE];
    bit [7:0] offsets[$];
    pnf_desc_t desc = make_desc(OPC_READ, 0, 0, 0, 10, 0, 9);
    pnf_expect read;
    pnf_nand_event_t found[$];
    longint unsigned quiet[$];
    longint unsigned during[$];
    longint unsigned restore_at;
    longint unsigned quiet_worst;
    longint unsigned during_worst;
    string quiet_text;
    string during_text;

    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    read_epochs();
    load_retry_program(0);
    for (int lun = 0; lun < 2; lun++) begin
      ladder(offsets, 7);
      load_retry_table(0, 0, lun, offsets);
    end
    set_retry_length(0, 7);
    reg_write(shadow_reg(0, BANK_TIMEOUT + 20'(4 * TO_FEATURE)), 100_000);
    commit_channel(0);

    // no restore anywhere
    for (int n = 0; n < INTAKE_SAMPLES; n++) begin
      longint unsigned sample;
      longint unsigned rung_at;
      intake_sample(INTAKE_CH, n, sample, rung_at);
      quiet.push_back(sample);
      clocks(500);
    end

    // a loop that decodes at step 1, so that its restore is the second feature write
    program_page(0, 0, 0, 10, 0, 9);
    slot_counts(counts, 4, 16'h0F0F, 300);
    inject_retry_errors(desc, counts, 8'h10, 0, 8);
    start_log(0, 0);
    submit(desc, read);
    wait_offset_writes(0, 0, 1);
    tb_top.phy_times[0].t_feat = INTAKE_RESTORE_BUSY;
    wait_offset_writes(0, 0, 2, 400_000);
    offset_writes(0, 0, found);
    restore_at = found.size() >= 2 ? found[1].at : model_now(0);
    for (int n = 0; n < INTAKE_SAMPLES; n++) begin
      longint unsigned sample;
      longint unsigned rung_at;
      while (model_now(0) < restore_at + 1000 + n * (INTAKE_RESTORE_BUSY - 8000) / INTAKE_SAMPLES) clocks(1);
      intake_sample(INTAKE_CH, 4 + n, sample, rung_at);
      check(rung_at - restore_at < INTAKE_RESTORE_BUSY,
            $sformatf("restore intake sample %0d: doorbell %0d clocks after the restore began, past its busy time", n,
                      rung_at - restore_at));
      during.push_back(sample);
    end
    wait_done(read, 200_000);
    tb_top.phy_times[0].t_feat = 200;
    check(read.got_status == ST_SUCCESS && read.retry_steps == 1,
          $sformatf("restore intake: the read completed %s, reference model predicts %0d steps, the case was built for 1",
                    status_name(read.got_status), read.retry_steps));
    check_offset_writes(0, 0, 0, read.retry_bank, channel_epoch[0], 1, "restore intake loop");
    clear_errors(desc);

    quiet_text = intake_figures(quiet, quiet_worst);
    during_text = intake_figures(during, during_worst);
    $display("RESTORE_INTAKE restore_intake: READ_ID doorbell to 90h, no restore %s, during a restore %s, %0d samples each, limit %0d",
             quiet_text, during_text, INTAKE_SAMPLES, quiet_worst + INTAKE_MARGIN);
    foreach (during[i]) begin
      check(during[i] <= quiet_worst + INTAKE_MARGIN,
            $sformatf("restore intake sample %0d: %0d clocks from doorbell to 90h during a restore, %0d with none",
                      i, during[i], quiet_worst));
    end
    hit("intake_during_restore");
    wait_quiet(200_000);
    check_ring_idle();
  endtask

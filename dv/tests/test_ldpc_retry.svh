  localparam int unsigned LR_CH = 6;
  localparam int unsigned LR_STEPS = 7;
  localparam int unsigned LR_MAGNITUDE = 3;
  localparam int unsigned LR_LIMIT = 12;

  // a read's jobs: sixteen first-pass jobs, then one retry job per re-read slot, all with the committed settings
  static function void check_retry_jobs(pnf_expect e, int unsigned first, string what);
    int unsigned first_pass = 0;
    int unsigned retry = 0;
    int unsigned bad = 0;
    foreach (pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i]) begin
      pnf_ldpc_job_pkg::pnf_ldpc_job_record record = pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i];
      if (record.number < first || record.job.ch != LR_CH) continue;
      if (record.job.kind == LDPC_FIRST) first_pass++;
      else if (record.job.kind == LDPC_RETRY) retry++;
      else bad++;
      if (record.job.hard_mag != LR_MAGNITUDE || record.job.iter_limit != LR_LIMIT) bad++;
    end
    check(first_pass == SLOTS_PER_PAGE && retry == e.reread_slots && bad == 0,
          $sformatf("%s: %0d first-pass and %0d retry jobs, %0d with another kind or setting, expected %0d and %0d with magnitude %0d and limit %0d",
                    what, first_pass, retry, bad, SLOTS_PER_PAGE, e.reread_slots, LR_MAGNITUDE, LR_LIMIT));
  endfunction

  // LDPC page with offset-dependent errors; a failing slot jumps from the sure count past the failing one
  static task ldpc_retry_read(int unsigned ce, int unsigned lun, int unsigned block, bit [15:0] failing,
                                 int unsigned background, bit [7:0] right, bit scramble, string what,
                                 int unsigned expected_steps);
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_PROGRAM, LR_CH, ce, lun, block, 0, ECC_LDPC, scramble);
    int unsigned counts[SLOTS_PER_PAGE];
    int unsigned epoch = channel_epoch[LR_CH];
    int unsigned first;
    longint unsigned beats;
    ldpc_program(desc, e);
    desc.opcode = OPC_READ;
    foreach (counts[k]) counts[k] = failing[k] ? 2 * LDPC_FAIL_ERRORS : background;
    inject_retry_errors(desc, counts, right, 4, LDPC_FAIL_ERRORS / 8);
    start_log(LR_CH, ce);
    beats = tb_top.data_beats[LR_CH];
    first = pnf_ldpc_job_pkg::pnf_ldpc_jobs::next_number();
    submit(desc, e);
    ldpc_alone(e);
    wait_done(e, 600_000);
    beats = tb_top.data_beats[LR_CH] - beats;
    what = $sformatf("%s (ch %0d ce %0d lun %0d block %0d)", what, LR_CH, ce, lun, block);
    check(e.retry_steps == expected_steps, $sformatf("%s: reference model predicts step %0d, the case was built for %0d",
                                                     what, e.retry_steps, expected_steps));
    check_offset_writes(LR_CH, ce, lun, e.retry_bank, epoch, e.retry_steps, what);
    check(count_events(LR_CH, ce, 8'h30, lun) == e.retry_steps + 1,
          $sformatf("%s: %0d array reads on the bus, expected %0d", what, count_events(LR_CH, ce, 8'h30, lun),
                    e.retry_steps + 1));
    check(beats == PAGE_BEATS + PAGE_BEATS / SLOTS_PER_PAGE * e.reread_slots + e.retry_steps + (e.retry_steps != 0),
          $sformatf("%s: %0d data beats, expected a page, %0d re-read slots and %0d feature writes", what, beats,
                    e.reread_slots, e.retry_steps + (e.retry_steps != 0)));
    check_retry_jobs(e, first, what);
    note($sformatf("%s: status %s, %0d retry steps, fail map %04h", what, status_name(e.got_status), e.retry_steps,
                   e.fail_map));
    hit($sformatf("ldpc_retry_steps_%0d", e.retry_steps));
    tb_top.targets[LR_CH][ce].log_events = 1'b0;
    clear_errors(desc);
  endtask

  static task test_ldpc_retry();
    bit [7:0] offsets[$];
    logic [31:0] value;
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    ldpc_require();
    read_epochs();
    for (int ce = 0; ce < 2; ce++) begin
      no_suspension(LR_CH, ce);
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, LR_STEPS);
        load_retry_table(LR_CH, ce, lun, offsets);
      end
    end
    set_retry_length(LR_CH, LR_STEPS);
    reg_read(shadow_reg(LR_CH, BANK_LDPC_CFG), value);
    reg_write(shadow_reg(LR_CH, BANK_LDPC_CFG), (value & ~32'h0000_3F07) | (LR_LIMIT << 8) | LR_MAGNITUDE);
    commit_channel(LR_CH);
    check_ldpc_cfg(LR_CH, LR_MAGNITUDE, LR_LIMIT);

    // offsets 10h * k, so the right offset 30h is met at step 3
    ldpc_retry_read(0, 0, 10, 16'h0024, 6, 8'h30, 1'b0, "two slots decode at step 3", 3);
    ldpc_retry_read(0, 1, 11, 16'h8001, 12, 8'h30, 1'b1, "two scrambled slots decode at step 3", 3);
    ldpc_retry_read(1, 0, 12, 16'hFFFF, 0, 8'h10, 1'b1, "every slot decodes at step 1", 1);
    ldpc_retry_read(1, 1, 13, 16'h0300, 8, 8'h7F, 1'b0, "the loop reaches the table end", LR_STEPS);
    ldpc_retry_read(0, 0, 14, 16'h0000, 12, 8'h00, 1'b0, "no slot fails", 0);
    wait_quiet(100_000);
    check_error_counts();
    check_ring_idle();
  endtask

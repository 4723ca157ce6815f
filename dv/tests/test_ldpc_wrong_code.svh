  localparam int unsigned WC_CH = 4;
  localparam int unsigned WC_STEPS = 3;

  // every job of a read that ran alone on its channel failed at the hard limit
  static function void all_jobs_failed(int unsigned ch, int unsigned first, int unsigned want_jobs,
                                       int unsigned limit, string what);
    int unsigned jobs = 0;
    int unsigned bad = 0;
    foreach (pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i]) begin
      pnf_ldpc_job_pkg::pnf_ldpc_job_record record = pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i];
      if (record.number < first || record.job.ch != ch) continue;
      jobs++;
      if (!record.result.fail || record.result.iterations != limit || record.write_word.size() != 0) bad++;
    end
    check(jobs == want_jobs && bad == 0, $sformatf("%s: %0d LDPC jobs, %0d of them not failed at the limit of %0d with no write, expected %0d failed jobs",
                                                   what, jobs, bad, limit, want_jobs));
  endfunction

  // a read whose code is not the page's: every slot fails at every step
  static task wrong_code_read(pnf_desc_t desc, int unsigned level, bit erased, string what);
    pnf_expect e;
    int unsigned epoch = channel_epoch[desc.ch];
    int unsigned first = pnf_ldpc_job_pkg::pnf_ldpc_jobs::next_number();
    int unsigned magnitude;
    int unsigned hard_limit;
    int unsigned soft_limit;
    longint unsigned beats;
    ldpc_cfg(desc.ch, magnitude, hard_limit, soft_limit);
    desc.opcode = OPC_READ;
    desc.t_level = level;
    what = $sformatf("%s (ch %0d ce %0d lun %0d block %0d page %0d read with t_level %0d)", what, desc.ch, desc.ce,
                     desc.lun, desc.block, desc.page, level);
    start_log(desc.ch, desc.ce);
    beats = tb_top.data_beats[desc.ch];
    submit(desc, e);
    if (is_ldpc(level)) ldpc_alone(e);
    if (erased) only(e, ST_UNCORRECTABLE);
    wait_done(e, 600_000);
    beats = tb_top.data_beats[desc.ch] - beats;
    check(e.got_status == ST_UNCORRECTABLE, $sformatf("%s: status %s, expected UNCORRECTABLE", what,
                                                      status_name(e.got_status)));
    if (erased) begin
      pnf_cqe_t cqe = completion_of(e.desc.cid);
      check(cqe.fail_map == 16'hFFFF && cqe.retry_steps == WC_STEPS && cqe.max_corrected == 0,
            $sformatf("%s: fail_map %04h after %0d steps with %0d corrected, expected FFFF after %0d with none", what,
                      cqe.fail_map, cqe.retry_steps, cqe.max_corrected, WC_STEPS));
      e.retry_steps = WC_STEPS;
    end
    check(e.retry_steps == WC_STEPS, $sformatf("%s: reference model predicts %0d steps, expected the whole table of %0d",
                                               what, e.retry_steps, WC_STEPS));
    check_offset_writes(desc.ch, desc.ce, desc.lun, e.retry_bank, epoch, WC_STEPS, what);
    check(count_events(desc.ch, desc.ce, 8'h30, desc.lun) == WC_STEPS + 1,
          $sformatf("%s: %0d array reads on the bus, expected %0d", what, count_events(desc.ch, desc.ce, 8'h30, desc.lun),
                    WC_STEPS + 1));
    check(beats == PAGE_BEATS * (WC_STEPS + 1) + WC_STEPS + 1,
          $sformatf("%s: %0d data beats, expected %0d pages and %0d feature writes", what, beats, WC_STEPS + 1,
                    WC_STEPS + 1));
    if (is_ldpc(level)) all_jobs_failed(desc.ch, first, SLOTS_PER_PAGE * (WC_STEPS + 1), hard_limit, what);
    tb_top.targets[desc.ch][desc.ce].log_events = 1'b0;
    note($sformatf("%s: %s after %0d steps", what, status_name(e.got_status), e.retry_steps));
    hit(is_ldpc(level) ? "wrong_code_ldpc_read" : "wrong_code_bch_read");
  endtask

  static task test_ldpc_wrong_code();
    bit [7:0] offsets[$];
    pnf_desc_t ldpc_page = make_desc(OPC_PROGRAM, WC_CH, 0, 0, 30, 0, ECC_LDPC, 1'b1);
    pnf_desc_t bch_page = make_desc(OPC_PROGRAM, WC_CH, 0, 1, 31, 0, 9, 1'b0);
    pnf_desc_t weak_page = make_desc(OPC_PROGRAM, WC_CH, 1, 0, 32, 0, 2, 1'b1);
    pnf_desc_t erased_page = make_desc(OPC_READ, WC_CH, 1, 1, 33, 5, ECC_LDPC, 1'b0);
    pnf_expect e;
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    ldpc_require();
    cqe_record = 1'b1;
    read_epochs();
    for (int ce = 0; ce < 2; ce++) begin
      no_suspension(WC_CH, ce);
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, WC_STEPS);
        load_retry_table(WC_CH, ce, lun, offsets);
      end
    end
    set_retry_length(WC_CH, WC_STEPS);
    commit_channel(WC_CH);

    ldpc_program(ldpc_page, e);
    ldpc_program(bch_page, e);
    ldpc_program(weak_page, e);

    wrong_code_read(ldpc_page, 9, 1'b0, "LDPC page read with BCH");
    wrong_code_read(ldpc_page, 1, 1'b0, "LDPC page read with BCH");
    wrong_code_read(bch_page, ECC_LDPC, 1'b0, "BCH page read with LDPC");
    wrong_code_read(weak_page, ECC_LDPC, 1'b0, "BCH page read with LDPC");
    wrong_code_read(erased_page, ECC_LDPC, 1'b1, "erased page read with LDPC");

    // the pages are unharmed and read with their own codes
    ldpc_page.opcode = OPC_READ;
    bch_page.opcode = OPC_READ;
    weak_page.opcode = OPC_READ;
    submit(ldpc_page, e);
    ldpc_alone(e);
    wait_done(e);
    check(e.got_status == ST_SUCCESS, $sformatf("LDPC page read with LDPC gave %s", status_name(e.got_status)));
    submit(bch_page, e);
    wait_done(e);
    check(e.got_status == ST_SUCCESS, $sformatf("BCH page read with its level gave %s", status_name(e.got_status)));
    submit(weak_page, e);
    wait_done(e);
    check(e.got_status == ST_SUCCESS, $sformatf("BCH page read with its level gave %s", status_name(e.got_status)));

    wait_quiet(100_000);
    check_error_counts();
    check_ring_idle();
  endtask

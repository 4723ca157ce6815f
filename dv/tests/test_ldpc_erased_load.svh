  localparam int unsigned EL_STEPS = 15;

  // erased-page reads on channel 0, one after another while any other channel's window is open
  static task erased_reads(ref pnf_expect done[$]);
    pnf_desc_t desc = make_desc(OPC_READ, 0, 0, 0, 200, 0, ECC_LDPC, 1'b0);
    bit any_open;
    do begin
      any_open = 1'b0;
      for (int ch = 1; ch < NUM_CH; ch++) any_open |= ldpc_window_open[ch];
      clocks(64);
    end while (!any_open);
    do begin
      pnf_expect e;
      submit(desc, e);
      only(e, ST_UNCORRECTABLE);
      wait_done(e, 2_000_000);
      done.push_back(e);
      any_open = 1'b0;
      for (int ch = 1; ch < NUM_CH; ch++) any_open |= ldpc_window_open[ch];
    end while (any_open);
  endtask

  static task test_ldpc_erased_load();
    bit [7:0] offsets[$];
    pnf_expect erased [$];
    int unsigned magnitude;
    int unsigned hard_limit;
    int unsigned soft_limit;
    hold_reset();
    set_nand_times(4000, 2000, 5000);
    host_mem.quiet();
    bring_up();
    ldpc_require();
    cqe_record = 1'b1;
    read_epochs();
    no_suspension(0, 0);
    ladder(offsets, EL_STEPS);
    load_retry_table(0, 0, 0, offsets);
    set_retry_length(0, EL_STEPS);
    commit_channel(0);
    ldpc_cfg(0, magnitude, hard_limit, soft_limit);
    note($sformatf("ch 0: hard magnitude %0d, hard iteration limit %0d", magnitude, hard_limit));

    ldpc_load_pages(8'hFE);
    fork
      ldpc_sustained(8'hFE, "ld4");
      erased_reads(erased);
    join

    // every erased read ran its whole table and failed in every slot
    check(erased.size() != 0, "channel 0 read no erased page while the other channels were measured");
    foreach (erased[i]) begin
      pnf_cqe_t cqe = completion_of(erased[i].desc.cid);
      check(cqe.status == ST_UNCORRECTABLE && cqe.fail_map == 16'hFFFF && cqe.retry_steps == EL_STEPS
            && cqe.info[13:8] == hard_limit,
            $sformatf("erased read %0d: %s, fail_map %04h after %0d steps, %0d iterations, expected UNCORRECTABLE, FFFF after %0d, %0d",
                      i, status_name(cqe.status), cqe.fail_map, cqe.retry_steps, cqe.info[13:8], EL_STEPS, hard_limit));
    end
    $display("THROUGHPUT ld4 channel 0 read an erased page %0d times through %0d retry steps, %0d decoder jobs",
             erased.size(), EL_STEPS, pnf_ldpc_job_pkg::pnf_ldpc_jobs::count(0));
    check_error_counts();
  endtask

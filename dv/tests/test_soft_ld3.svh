  localparam int unsigned SLD3_OWNER_CH = 0;
  localparam int unsigned SLD3_CH = 1;
  localparam int unsigned SLD3_OTHER_CH = 2;
  localparam int unsigned SLD3_ERASE_TIMEOUT = 20_000;

  // a read of lun 0 that has ended its retry loop with failed slots while another channel owns the
  // store, so that it waits for the store
  static task sld3_waiting_read(int unsigned block, output pnf_desc_t desc, output pnf_expect e, input string what);
    soft_kind_e kinds[SLOTS_PER_PAGE];
    int first;
    desc = make_desc(OPC_PROGRAM, SLD3_CH, 0, 0, block, 0, ECC_LDPC, 1'b1);
    ldpc_program(desc, e);
    soft_kinds(kinds, 16'h0003);
    first = pnf_ldpc_job_pkg::pnf_ldpc_jobs::next_number();
    soft_submit(desc, kinds, e, 16'h0000, 1);
    wait_retry_jobs(SLD3_CH, first, 2, what);
    clocks(2000);
    check(owner_running(SLD3_OWNER_CH), $sformatf("%s: the store owner ended its strobes before the read waited", what));
  endtask

  static task test_soft_ld3();
    pnf_desc_t owner;
    pnf_desc_t desc;
    pnf_expect owner_entry;
    pnf_expect e;
    pnf_expect stop;
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    string what;
    soft_start();
    soft_channel(SLD3_OWNER_CH, 1, SOFT_LEN_MAX);
    soft_channel_timeouts(SLD3_CH, 1, SOFT_LEN_MAX, 1'b0, profile.timeout[TO_READ], SLD3_ERASE_TIMEOUT);
    soft_channel(SLD3_OTHER_CH, 1, SOFT_LEN_MAX);
    start_log(SLD3_CH, 0);
    soft_owner(SLD3_OWNER_CH, 70, owner, owner_entry);

    // RESET_LUN of the CE mate
    what = "RESET_LUN of the CE mate of a read waiting for the store";
    sld3_waiting_read(71, desc, e, what);
    soft_stopped(e, ST_ABORTED_BY_RESET);
    submit(make_desc(OPC_RESET_LUN, SLD3_CH, 0, 1), stop);
    wait_done(e, 400_000);
    wait_done(stop, 400_000);
    check(e.got_status == ST_ABORTED_BY_RESET, $sformatf("%s: read ended %s", what, status_name(e.got_status)));
    check(stop.got_status == ST_SUCCESS, $sformatf("%s: RESET_LUN ended %s", what, status_name(stop.got_status)));
    check_soft_info(e, 1'b0, what);
    wait_entry0(SLD3_CH, 0, 0, what);
    clear_errors(desc);
    hit("soft_ld3_reset");

    // busy timeout of the CE mate's erase
    what = "erase timeout of the CE mate of a read waiting for the store";
    sld3_waiting_read(72, desc, e, what);
    soft_stopped(e, ST_TIMEOUT);
    tb_top.targets[SLD3_CH][0].hang_next(1, KIND_ERASE);
    submit(make_desc(OPC_ERASE, SLD3_CH, 0, 1, 73), stop);
    only(stop, ST_TIMEOUT);
    wait_done(e, 400_000);
    wait_done(stop, 400_000);
    check(e.got_status == ST_TIMEOUT, $sformatf("%s: read ended %s", what, status_name(e.got_status)));
    check(stop.got_status == ST_TIMEOUT, $sformatf("%s: erase ended %s", what, status_name(stop.got_status)));
    check_soft_info(e, 1'b0, what);
    check(owner_running(SLD3_OWNER_CH), $sformatf("%s: the store owner ended its strobes before the timeout", what));
    wait_entry0(SLD3_CH, 0, 0, what);
    clear_errors(desc);
    hit("soft_ld3_timeout");

    // later store requests are served
    owner_done(SLD3_OWNER_CH, owner, owner_entry);
    begin
      soft_kind_e kinds[SLOTS_PER_PAGE];
      soft_kinds(kinds, 16'h0001);
      soft_read(make_desc(OPC_PROGRAM, SLD3_OTHER_CH, 0, 0, 74, 0, ECC_LDPC, 1'b0), kinds, 16'h0000, 1, SOFT_LEN_MAX,
                "soft loop on another channel after the withdrawals", e);
      soft_read(make_desc(OPC_PROGRAM, SLD3_CH, 0, 0, 75, 0, ECC_LDPC, 1'b1), kinds, 16'h0000, 1, SOFT_LEN_MAX,
                "soft loop on the reset CE", e);
    end
    soft_finish();
  endtask

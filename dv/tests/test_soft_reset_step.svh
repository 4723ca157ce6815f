  localparam int unsigned SRST_CH = 5;

  static task test_soft_reset_step();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_PROGRAM, SRST_CH, 0, 0, 20, 0, ECC_LDPC, 1'b1);
    pnf_expect e;
    pnf_expect reset;
    string what = "RESET_LUN during soft step 3";
    soft_start();
    soft_channel(SRST_CH, 1, SOFT_LEN_MAX);
    ldpc_program(desc, e);
    start_log(SRST_CH, 0);
    soft_kinds(kinds, 16'h000F);
    soft_submit(desc, kinds, e, 16'h0000, 1);
    soft_stopped(e, ST_ABORTED_BY_RESET);
    wait_soft_step(SRST_CH, 0, 1, 3, what);
    submit(make_desc(OPC_RESET_LUN, SRST_CH, 0, 0), reset);
    wait_done(e, 400_000);
    wait_done(reset, 400_000);
    check(e.got_status == ST_ABORTED_BY_RESET, $sformatf("%s: read ended %s", what, status_name(e.got_status)));
    check(reset.got_status == ST_SUCCESS, $sformatf("%s: RESET_LUN ended %s", what, status_name(reset.got_status)));
    check_soft_info(e, 1'b0, what);
    hit("soft_reset_step");
    soft_after_reset(desc, what);

    // the store is free again
    soft_kinds(kinds, 16'h0011);
    soft_read(make_desc(OPC_PROGRAM, SRST_CH, 1, 0, 21, 0, ECC_LDPC, 1'b0), kinds, 16'h0000, 1, SOFT_LEN_MAX,
              "soft loop after the reset", e);
    soft_finish();
  endtask

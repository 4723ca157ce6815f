  localparam int unsigned STO_CH = 6;
  localparam int unsigned STO_READ_TIMEOUT = 30_000;

  static task test_soft_timeout_step();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_PROGRAM, STO_CH, 0, 1, 22, 0, ECC_LDPC, 1'b1);
    pnf_expect e;
    string what = "busy timeout of soft step 2";
    soft_start();
    soft_channel_timeouts(STO_CH, 1, SOFT_LEN_MAX, 1'b1, STO_READ_TIMEOUT, 200_000);
    ldpc_program(desc, e);
    start_log(STO_CH, 0);
    soft_kinds(kinds, 16'h00F0);
    soft_submit(desc, kinds, e, 16'h0000, 1);
    soft_stopped(e, ST_TIMEOUT);

    // the array read that follows the step's feature write never ends
    wait_soft_step(STO_CH, 0, 1, 2, what);
    tb_top.targets[STO_CH][0].hang_next(1, KIND_READ);
    wait_done(e, 400_000);
    check(e.got_status == ST_TIMEOUT, $sformatf("%s: read ended %s", what, status_name(e.got_status)));
    check_soft_info(e, 1'b0, what);
    check(count_events(STO_CH, 0, 8'h30, 1) == 1 + 1 + 3,
          $sformatf("%s: %0d array reads on the bus, expected the first pass, one retry step and three soft steps", what,
                    count_events(STO_CH, 0, 8'h30, 1)));
    hit("soft_timeout_step");
    soft_after_reset(desc, what);

    soft_kinds(kinds, 16'h0101);
    soft_read(make_desc(OPC_PROGRAM, STO_CH, 1, 1, 23, 0, ECC_LDPC, 1'b0), kinds, 16'h0000, 1, SOFT_LEN_MAX,
              "soft loop after the timeout", e);
    soft_finish();
  endtask

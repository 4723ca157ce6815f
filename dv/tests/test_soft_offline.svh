  localparam int unsigned SOFF_CH = 5;

  static task test_soft_offline();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_PROGRAM, SOFF_CH, 0, 0, 26, 0, ECC_LDPC, 1'b1);
    pnf_expect e;
    pnf_expect queued[$];
    bit [7:0] want[$];
    string what = "offline during a soft loop";
    soft_start();
    soft_channel(SOFF_CH, 1, SOFT_LEN_MAX);
    ldpc_program(desc, e);
    for (int n = 0; n < 4; n++) program_page(SOFF_CH, 1, 0, 50 + n, 0, 9);
    start_log(SOFF_CH, 0);
    soft_kinds(kinds, 16'h0F00);
    soft_submit(desc, kinds, e, 16'h0000, 1);

    // the read of the soft lun waits behind the loop; the reads of CE 1 can run before the offline
    for (int n = 0; n < 4; n++) begin
      pnf_expect q;
      submit(make_desc(OPC_READ, SOFF_CH, 1, 0, 50 + n, 0, 9, 1'b0), q);
      q.allow(ST_ABORTED);
      queued.push_back(q);
    end
    begin
      pnf_expect q;
      submit(make_desc(OPC_READ, SOFF_CH, 0, 0, 27, 0, ECC_LDPC, 1'b0), q);
      only(q, ST_ABORTED);
      queued.push_back(q);
    end
    wait_soft_step(SOFF_CH, 0, 1, 1, what);
    reg_write(ch_reg(SOFF_CH, CH_CTRL), 32'h0000_FF01);
    ref_model.offline[SOFF_CH] = 1'b1;
    hit("soft_offline");

    wait_done(e, 900_000);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: the soft read ended %s", what, status_name(e.got_status)));
    check_soft_info(e, 1'b1, what);
    soft_counted(e);
    foreach (queued[i]) wait_done(queued[i], 400_000);
    soft_offsets(1, SOFT_LEN_MAX, 1'b1, want);
    wait_offset_writes(SOFF_CH, 0, want.size());
    check_soft_writes(SOFF_CH, 0, channel_epoch[SOFF_CH], want, what);
    wait_entry0(SOFF_CH, 0, 0, what);
    wait_sweep_done(SOFF_CH);
    tb_top.targets[SOFF_CH][0].log_events = 1'b0;
    clear_errors(desc);

    // back online, the page reads clean
    reg_write(ch_reg(SOFF_CH, CH_CTRL), 32'h0000_FF00);
    ref_model.offline[SOFF_CH] = 1'b0;
    desc.opcode = OPC_READ;
    submit(desc, e);
    wait_done(e, 400_000);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: read after the channel came back ended %s", what,
                                                status_name(e.got_status)));
    soft_finish();
  endtask

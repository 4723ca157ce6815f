  localparam int unsigned SPAIR_CH = 0;

  // a read pair behind an erase, so that both halves are queued together; one half goes soft
  static task soft_pair_round(int unsigned block, bit soft_half, string what);
    soft_kind_e kinds[SLOTS_PER_PAGE];
    soft_kind_e clean[SLOTS_PER_PAGE];
    pnf_desc_t a = pairs_desc(OPC_PROGRAM, SPAIR_CH, 0, 0, block, 0, 1'b0, 1'b1);
    pnf_desc_t b = pairs_desc(OPC_PROGRAM, SPAIR_CH, 0, 0, block + 1, 0, 1'b0, 1'b0);
    pnf_expect ea;
    pnf_expect eb;
    pnf_expect blocker;
    pnf_expect soft_entry;
    a.t_level = ECC_LDPC;
    b.t_level = ECC_LDPC;
    ldpc_program(a, ea);
    ldpc_program(b, eb);
    a.opcode = OPC_READ;
    b.opcode = OPC_READ;
    a.flags[FLAG_MULTI_PLANE] = 1'b1;
    b.flags[FLAG_MULTI_PLANE] = 1'b1;
    soft_kinds(kinds, 16'h0081);
    soft_kinds(clean, 16'h0000);
    soft_inject(soft_half ? b : a, kinds);
    soft_inject(soft_half ? a : b, clean);
    pairs_blocker(SPAIR_CH, 0, 0, blocker);
    pairs_submit_two(a, b, ea, eb);
    soft_entry = soft_half ? eb : ea;
    soft_expect(soft_entry, 16'h0000, 1);
    pairs_queued_behind(SPAIR_CH, 0, 0, what);
    wait_done(ea, 900_000);
    wait_done(eb, 900_000);
    wait_done(blocker, 400_000);
    check(ea.got_status == ST_SUCCESS && eb.got_status == ST_SUCCESS,
          $sformatf("%s: the halves ended %s and %s", what, status_name(ea.got_status), status_name(eb.got_status)));
    check_soft_info(ea, !soft_half, what);
    check_soft_info(eb, soft_half, what);
    soft_counted(soft_entry);
    wait_entry0(SPAIR_CH, 0, 0, what);
    note($sformatf("%s: %s", what, pnf_ref_model::pairs_with(a, b) ? "ran as a pair" : "not paired by the rules"));
    clear_errors(a);
    clear_errors(b);
  endtask

  static task test_soft_pair();
    soft_start();
    soft_channel(SPAIR_CH, 1, SOFT_LEN_MAX);
    soft_pair_round(24, 1'b0, "read pair with plane 0 going soft");
    soft_pair_round(26, 1'b1, "read pair with plane 1 going soft");
    hit("soft_pair_one_half");
    soft_finish();
  endtask

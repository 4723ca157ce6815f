  localparam int unsigned SPAR_CH = 3;

  static task test_soft_partial();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_expect e;
    soft_start();
    soft_channel(SPAR_CH, 1, SOFT_LEN_MAX);

    // slots 4, 5 and 9 have errors beyond every strobe
    soft_kinds(kinds, 16'h000F, 16'h0230);
    soft_read(make_desc(OPC_PROGRAM, SPAR_CH, 0, 1, 12, 0, ECC_LDPC, 1'b1), kinds, 16'h0230, 1, SOFT_LEN_MAX,
              "three slots fail the soft decode", e);
    check(e.got_status == ST_UNCORRECTABLE, $sformatf("soft loop with three failing slots ended %s",
                                                      status_name(e.got_status)));
    soft_kinds(kinds, 16'h0000, 16'h8000);
    soft_read(make_desc(OPC_PROGRAM, SPAR_CH, 1, 0, 13, 0, ECC_LDPC, 1'b0), kinds, 16'h8000, 1, SOFT_LEN_MAX,
              "one slot fails the soft decode", e);
    hit("soft_partial");
    soft_finish();
  endtask

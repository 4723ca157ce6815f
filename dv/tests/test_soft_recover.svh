  localparam int unsigned SREC_CH = 2;
  localparam int unsigned SREC_RETRY_LEN = 2;

  static task test_soft_recover();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_PROGRAM, SREC_CH, 0, 0, 10, 0, ECC_LDPC, 1'b1);
    pnf_expect e;
    soft_start();
    soft_channel(SREC_CH, SREC_RETRY_LEN, SOFT_LEN_MAX);

    soft_kinds(kinds, 16'hFFFF);
    soft_read(desc, kinds, 16'h0000, SREC_RETRY_LEN, SOFT_LEN_MAX, "every slot recovered by soft decoding", e);
    check(e.got_status == ST_SUCCESS, $sformatf("soft recovery of a whole page ended %s", status_name(e.got_status)));
    hit("soft_recover_page");

    // the same page again without soft bits, and an unscrambled page with four soft slots
    desc.opcode = OPC_READ;
    submit(desc, e);
    wait_done(e, 400_000);
    check(e.got_status == ST_SUCCESS, $sformatf("clean read after the soft loop ended %s", status_name(e.got_status)));
    soft_kinds(kinds, 16'h8421);
    soft_read(make_desc(OPC_PROGRAM, SREC_CH, 1, 1, 11, 3, ECC_LDPC, 1'b0), kinds, 16'h0000, SREC_RETRY_LEN,
              SOFT_LEN_MAX, "four slots recovered by soft decoding", e);
    soft_finish();
  endtask

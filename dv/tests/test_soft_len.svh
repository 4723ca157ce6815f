  localparam int unsigned SLEN_CH = 7;
  localparam int unsigned SLEN_RETRY_LEN = 2;
  localparam logic [31:0] SLEN_MAG_ONE = 32'h0005_394F;

  static task test_soft_len();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_expect e;
    logic [31:0] value;
    soft_start();
    reg_expect(active_reg(SLEN_CH, BANK_SOFT_MAG), SOFT_MAG_RESET, '1, "SOFT_MAG after reset");
    reg_expect(active_reg(SLEN_CH, BANK_LDPC_CFG), 32'h0, 32'h0700_0000, "LDPC_CFG.SOFT_LEN after reset");

    // a SOFT_LEN above 6 is stored as 6
    reg_read(shadow_reg(SLEN_CH, BANK_LDPC_CFG), value);
    reg_write(shadow_reg(SLEN_CH, BANK_LDPC_CFG), (value & ~32'h0700_0000) | 32'h0700_0000);
    reg_expect(shadow_reg(SLEN_CH, BANK_LDPC_CFG), 32'h0600_0000, 32'h0700_0000, "LDPC_CFG.SOFT_LEN written with 7");

    soft_channel(SLEN_CH, SLEN_RETRY_LEN, 0);
    soft_kinds(kinds, 16'h0003);
    soft_read(make_desc(OPC_PROGRAM, SLEN_CH, 0, 0, 14, 0, ECC_LDPC, 1'b1), kinds, 16'h0003, SLEN_RETRY_LEN, 0,
              "SOFT_LEN 0", e);
    check(e.got_status == ST_UNCORRECTABLE, $sformatf("SOFT_LEN 0 read ended %s", status_name(e.got_status)));

    // one strobe, with a magnitude of 1 for a count of 1
    soft_channel(SLEN_CH, SLEN_RETRY_LEN, 1, SLEN_MAG_ONE);
    soft_kinds(kinds, 16'h000C, 16'h0000, SOFT_NEAR);
    soft_read(make_desc(OPC_PROGRAM, SLEN_CH, 0, 1, 15, 0, ECC_LDPC, 1'b0), kinds, 16'h0000, SLEN_RETRY_LEN, 1,
              "SOFT_LEN 1", e);
    check(e.got_status == ST_SUCCESS, $sformatf("SOFT_LEN 1 read ended %s", status_name(e.got_status)));

    soft_channel(SLEN_CH, SLEN_RETRY_LEN, SOFT_LEN_MAX);
    soft_kinds(kinds, 16'h0030);
    soft_read(make_desc(OPC_PROGRAM, SLEN_CH, 1, 0, 16, 0, ECC_LDPC, 1'b1), kinds, 16'h0000, SLEN_RETRY_LEN,
              SOFT_LEN_MAX, "SOFT_LEN 6", e);
    check(e.got_status == ST_SUCCESS, $sformatf("SOFT_LEN 6 read ended %s", status_name(e.got_status)));
    hit("soft_len_0_1_6");
    soft_finish();
  endtask

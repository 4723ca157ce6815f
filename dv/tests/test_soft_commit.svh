  localparam int unsigned SCOM_CH = 4;
  localparam bit [7:0] SCOM_STROBES = 8'h10;

  static task test_soft_commit();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_PROGRAM, SCOM_CH, 0, 0, 18, 0, ECC_LDPC, 1'b1);
    pnf_expect e;
    bit [7:0] want[$];
    int unsigned old_epoch;
    logic [31:0] status;
    string what = "COMMIT during soft step 2";
    soft_start();
    soft_channel(SCOM_CH, 1, SOFT_LEN_MAX);
    old_epoch = channel_epoch[SCOM_CH];

    // the next bank moves the strobes to 11h to 16h
    soft_bank(SCOM_CH, 1, SOFT_LEN_MAX);
    for (int ce = 0; ce < SOFT_CES; ce++) begin
      for (int lun = 0; lun < 2; lun++) begin
        for (int k = 1; k < 8; k++) begin
          reg_write(shadow_reg(SCOM_CH, BANK_SOFT + 20'(32 * (2 * ce + lun) + 4 * k)), SCOM_STROBES + k);
        end
      end
    end

    ldpc_program(desc, e);
    start_log(SCOM_CH, 0);
    soft_kinds(kinds, 16'h0003);
    soft_submit(desc, kinds, e, 16'h0000, 1);
    wait_soft_step(SCOM_CH, 0, 1, 2, what);
    commit_channel(SCOM_CH);
    hit("soft_commit_step2");
    reg_read(ch_reg(SCOM_CH, CH_STATUS), status);
    check(status[CH_STATUS_SHADOW_BUSY], $sformatf("%s: CH_STATUS %08h, SHADOW_BUSY expected while the loop runs", what,
                                                   status));
    reg_write(shadow_reg(SCOM_CH, BANK_SOFT + 20'h4), 32'h55, RESP_SLVERR);
    reg_write(shadow_reg(SCOM_CH, BANK_SOFT_MAG), 32'h0, RESP_SLVERR);
    reg_write(shadow_reg(SCOM_CH, BANK_LDPC_CFG), 32'h0, RESP_SLVERR);

    wait_done(e, 900_000);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: read ended %s", what, status_name(e.got_status)));
    check_soft_info(e, 1'b1, what);
    soft_counted(e);
    soft_offsets(1, SOFT_LEN_MAX, 1'b1, want);
    wait_offset_writes(SCOM_CH, 0, want.size());
    check_soft_writes(SCOM_CH, 0, old_epoch, want, what);

    // shadow writes are refused until the restore has ended, then taken
    reg_read(ch_reg(SCOM_CH, CH_STATUS), status);
    if (status[CH_STATUS_SHADOW_BUSY]) begin
      reg_write(shadow_reg(SCOM_CH, BANK_SOFT + 20'h4), 32'h55, RESP_SLVERR);
      hit("soft_commit_refused_after_completion");
    end
    soft_shadow_idle(SCOM_CH);
    wait_entry0(SCOM_CH, 0, 0, what);
    reg_expect(shadow_reg(SCOM_CH, BANK_SOFT + 20'h4), 32'h1, 32'hFF, "SOFT[0][1] of the old bank after refused writes");
    reg_expect(shadow_reg(SCOM_CH, BANK_SOFT_MAG), SOFT_MAG_RESET, '1, "SOFT_MAG of the old bank after a refused write");
    reg_write(shadow_reg(SCOM_CH, BANK_SOFT + 20'h4), 32'h1);
    tb_top.targets[SCOM_CH][0].log_events = 1'b0;
    clear_errors(desc);

    // a read in the new epoch takes the new strobes
    soft_read(make_desc(OPC_PROGRAM, SCOM_CH, 0, 1, 19, 0, ECC_LDPC, 1'b0), kinds, 16'h0000, 1, SOFT_LEN_MAX,
              "soft loop in the new epoch", e, SCOM_STROBES);
    soft_finish();
  endtask

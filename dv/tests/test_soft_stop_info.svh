  // soft bank of the channel with the read timeout given to the bank and the phy model
  static task ssi_bank(int unsigned ch, bit short_timeout);
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    if (short_timeout) profile.timeout[TO_READ] = 24'(SSI_READ_TIMEOUT);
    for (int ce = 0; ce < SOFT_CES; ce++) no_suspension(ch, ce);
    soft_bank(ch, SSI_RETRY_LEN, SSI_SOFT_LEN);
    reg_write(shadow_reg(ch, BANK_LDPC_CFG), SSI_LDPC_CFG);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * TO_READ)), profile.timeout[TO_READ]);
    soft_phy_profile(ch, (channel_epoch[ch] + 1) % 256, profile);
    reg_write(ch_reg(ch, CH_COMMIT), 32'h1);
    channel_epoch[ch] = (channel_epoch[ch] + 1) % 256;
    ref_model.read_bank[ch] = channel_epoch[ch] % 2;
  endtask

  // one read with two slots that fail every hard pass, stopped after the offset write of its step
  static task ssi_run(ssi_case_t c, int unsigned ch);
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, 0, 0, 30, 0, ECC_LDPC, 1'b1);
    pnf_expect e;
    pnf_expect reset;
    string what = ssi_name(c, ch);
    int unsigned first;

    ssi_bank(ch, !c.by_reset);
    ldpc_program(desc, e);
    start_log(ch, 0);
    first = pnf_ldpc_job_pkg::pnf_ldpc_jobs::next_number();
    soft_kinds(kinds, SSI_FAILING);
    soft_submit(desc, kinds, e, 16'h0000, SSI_RETRY_LEN);
    soft_stopped(e, c.by_reset ? ST_ABORTED_BY_RESET : ST_TIMEOUT);

    if (c.in_soft) wait_soft_step(ch, 0, SSI_RETRY_LEN, c.step, what);
    else wait_offset_writes(ch, 0, c.step);
    if (c.by_reset) submit(make_desc(OPC_RESET_LUN, ch, 0, 0), reset);
    else tb_top.targets[ch][0].hang_next(0, KIND_READ);
    wait_done(e, 400_000);
    if (c.by_reset) begin
      wait_done(reset, 400_000);
      check(reset.got_status == ST_SUCCESS, $sformatf("%s: RESET_LUN ended %s", what, status_name(reset.got_status)));
    end

    ssi_check(c, ch, first, completion_of(e.desc.cid), what);
    soft_after_reset(desc, what);
  endtask

  static task test_soft_stop_info();
    ssi_case_t cases[$];
    ssi_cases(cases);
    soft_start();
    foreach (cases[i]) ssi_run(cases[i], i);
    soft_finish();
  endtask

  // a slower profile committed while a read of the old epoch is in its data-out
  static task profile_commit_in_dout(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block);
    pnf_expect first_read;
    pnf_expect second_read;
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, ce, lun, block, 0, 5, 1'b1);
    pnf_profile_t slow = slow_profile();
    int unsigned old_epoch;
    int unsigned new_epoch;
    longint unsigned old_beats;
    longint unsigned old_clocks;
    longint unsigned beats;
    longint unsigned dout_clocks;
    longint unsigned at_commit;
    longint unsigned unused;
    longint unsigned reads_before;
    longint unsigned checked_before;
    logic [31:0] status;
    string what = $sformatf("ch %0d profile commit in data-out", ch);

    run_wait(desc, e);
    copy_bank(ch);
    write_shadow_profile(ch, slow);
    old_epoch = channel_epoch[ch];
    new_epoch = (old_epoch + 1) % 256;
    desc.opcode = OPC_READ;
    phy_dout(ch, ce, old_epoch, old_beats, old_clocks);
    reads_before = tb_stream_top.targets[ch][ce].lun[lun].ops_done[KIND_READ];
    submit(desc, first_read);
    wait_read_started(ch, ce, lun, reads_before, what);
    while (tb_stream_top.targets[ch][ce].lun[lun].column_beat < 1024) clocks(1);
    phy_dout(ch, ce, old_epoch, at_commit, unused);
    at_commit -= old_beats;
    commit_profile(ch, slow);
    check(at_commit >= 1024 && at_commit < PAGE_BEATS - 1024,
          $sformatf("%s: commit lands mid data-out (%0d of %0d beats moved)", what, at_commit, PAGE_BEATS));
    hit("commit_during_dout");

    // bank changes are refused while the old bank is busy
    reg_read(ch_reg(ch, CH_STATUS), status);
    check(status[CH_STATUS_SHADOW_BUSY], $sformatf("%s: SHADOW_BUSY is clear while the read of the old epoch runs", what));
    reg_write(ch_reg(ch, CH_COMMIT), 1, RESP_SLVERR);
    reg_write(ch_reg(ch, CH_COPY), 1, RESP_SLVERR);
    reg_write(shadow_reg(ch, BANK_RETRY + 4), 32'h0000_0055, RESP_SLVERR);
    check(!first_read.completed, $sformatf("%s: the refusals were seen while the old read still ran", what));
    for (int other = 0; other < NUM_CH; other++) begin
      if (other != ch) begin
        reg_expect(ch_reg(other, CH_STATUS), channel_epoch[other], 32'hFF, $sformatf("ch %0d CH_STATUS.EPOCH", other));
      end
    end

    // the old read ends at the old data-out timing despite the host's back-pressure
    wait_done(first_read);
    phy_dout(ch, ce, old_epoch, beats, dout_clocks);
    beats -= old_beats;
    dout_clocks -= old_clocks;
    check(beats == PAGE_BEATS && dout_clocks == PAGE_BEATS,
          $sformatf("%s: %0d beats in %0d clocks under the old epoch, expected %0d in %0d", what, beats, dout_clocks,
                    PAGE_BEATS, PAGE_BEATS));
    phy_dout(ch, ce, new_epoch, beats, dout_clocks);
    check(beats == 0, $sformatf("%s: %0d data-out beats of the CE carried the new epoch before the next read", what, beats));

    // the next read runs at two clocks a beat
    checked_before = phy_checked(ch, new_epoch);
    run_wait(desc, second_read);
    phy_dout(ch, ce, new_epoch, beats, dout_clocks);
    check(beats == PAGE_BEATS && dout_clocks == 2 * PAGE_BEATS,
          $sformatf("%s: %0d beats in %0d clocks under the new epoch, expected %0d in %0d", what, beats, dout_clocks,
                    PAGE_BEATS, 2 * PAGE_BEATS));
    check(phy_checked(ch, new_epoch) - checked_before >= PAGE_BEATS,
          $sformatf("%s: PHY model checked %0d cycles against the slower profile", what,
                    phy_checked(ch, new_epoch) - checked_before));
    wait_shadow_free(ch, status);
  endtask


  localparam int unsigned SCD_CH = 2;

  static task test_stream_commit_dout();
    pnf_expect e;
    pnf_desc_t desc;
    logic [31:0] status;
    longint unsigned beats;
    longint unsigned dout_clocks;
    hold_reset();
    set_nand_times(2000, 2000, 10_000);
    rdata_stall_pct = 40;
    cmpl_stall_pct = 30;
    bring_up();
    read_epochs();
    side_traffic_start(SCD_CH);
    clocks(3000);

    profile_commit_in_dout(SCD_CH, 0, 0, 20);

    // a program and its read-back under the slower profile
    desc = make_desc(OPC_PROGRAM, SCD_CH, 0, 0, 20, 1, 9);
    run_wait(desc, e);
    desc.opcode = OPC_READ;
    run_wait(desc, e);

    // once the old bank has drained, a copy and a second commit are taken
    copy_bank(SCD_CH);
    reg_expect(shadow_reg(SCD_CH, phase_reg(CYC_DOUT, 0)), phase_value(slow_profile(), CYC_DOUT, 0), 32'h3FFF,
               "shadow PHASE[3][0] after a copy");
    commit_profile(SCD_CH, slow_profile());
    run_wait(desc, e);
    phy_dout(SCD_CH, 0, channel_epoch[SCD_CH], beats, dout_clocks);
    check(beats == PAGE_BEATS && dout_clocks == 2 * PAGE_BEATS,
          $sformatf("read after the second commit: %0d beats in %0d clocks, expected %0d in %0d", beats, dout_clocks,
                    PAGE_BEATS, 2 * PAGE_BEATS));
    hit("commit_after_drain");

    side_traffic_stop();
    wait_quiet();
    check_tags_free();
  endtask

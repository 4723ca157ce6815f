  localparam int unsigned CM_CH = 3;
  localparam int unsigned CM_WINDOW = 2;
  localparam int unsigned CM_READ_TIMEOUT = 30_000;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  static bit commit_traffic_stop;
  static int unsigned commit_traffic_running;

  // per-channel PHY model access
  static function void phy_set_profile(int unsigned ch, int unsigned epoch, pnf_profile_t profile);
    case (ch)
      0: tb_top.g_ch[0].u_phy.set_profile(epoch, profile);
      1: tb_top.g_ch[1].u_phy.set_profile(epoch, profile);
      2: tb_top.g_ch[2].u_phy.set_profile(epoch, profile);
      3: tb_top.g_ch[3].u_phy.set_profile(epoch, profile);
      4: tb_top.g_ch[4].u_phy.set_profile(epoch, profile);
      5: tb_top.g_ch[5].u_phy.set_profile(epoch, profile);
      6: tb_top.g_ch[6].u_phy.set_profile(epoch, profile);
      default: tb_top.g_ch[7].u_phy.set_profile(epoch, profile);
    endcase
  endfunction

  static function void phy_dout(int unsigned ch, int unsigned ce, int unsigned epoch,
                                   output longint unsigned beats, output longint unsigned dout_clocks);
    case (ch)
      3: begin
        beats = tb_top.g_ch[3].u_phy.ce_dout_beats[ce][epoch];
        dout_clocks = tb_top.g_ch[3].u_phy.ce_dout_clocks[ce][epoch];
      end
      default: begin
        beats = tb_top.g_ch[4].u_phy.ce_dout_beats[ce][epoch];
        dout_clocks = tb_top.g_ch[4].u_phy.ce_dout_clocks[ce][epoch];
      end
    endcase
  endfunction

  static function longint unsigned phy_checked(int unsigned ch, int unsigned epoch);
    case (ch)
      3: return tb_top.g_ch[3].u_phy.checked_cycles[epoch];
      default: return tb_top.g_ch[4].u_phy.checked_cycles[epoch];
    endcase
  endfunction

  // every phase of the reset profile made longer
  static function pnf_profile_t commit_slow_profile();
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    profile.cyc[CYC_CMD][0].count = 6;
    profile.cyc[CYC_CMD][1].count = 4;
    profile.cyc[CYC_ADDR][0].count = 6;
    profile.cyc[CYC_ADDR][1].count = 4;
    profile.cyc[CYC_DIN][0].count = 2;
    profile.cyc[CYC_DOUT][0].count = 2;
    profile.cyc[CYC_STAT][0].count = 5;
    profile.cyc[CYC_STAT][1].count = 4;
    return profile;
  endfunction

  static function logic [31:0] phase_value(pnf_profile_t profile, int unsigned cycle_type, int unsigned phase);
    return {18'd0, profile.cyc[cycle_type][phase].vec, profile.cyc[cycle_type][phase].count};
  endfunction

  static task write_shadow_phases(int unsigned ch, pnf_profile_t profile);
    for (int cyc = 0; cyc < NUM_CYC_TYPES; cyc++) begin
      for (int ph = 0; ph < NUM_PHASES; ph++) begin
        reg_write(shadow_reg(ch, phase_reg(cyc, ph)), phase_value(profile, cyc, ph));
      end
    end
  endtask

  static task wait_shadow_free(int unsigned ch, output logic [31:0] status, input int unsigned limit = 300_000);
    longint unsigned start = tb_top.cycle;
    do begin
      reg_read(ch_reg(ch, CH_STATUS), status);
      if (!status[CH_STATUS_SHADOW_BUSY]) return;
      clocks(200);
    end while (tb_top.cycle - start < limit);
    fail($sformatf("ch %0d: SHADOW_BUSY still set %0d clocks after the commit", ch, limit));
  endtask

  // programs and read-backs on CEs 4 to 7 of one channel, a few in flight, until stopped
  static task commit_traffic(int unsigned ch);
    pnf_expect window [$];
    int unsigned n = 0;
    while (!commit_traffic_stop) begin
      pnf_expect e;
      pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, 4 + n % 4, 1, 900 + n / 64, (n / 4) % 16, 9, n % 2 == 1);
      while (window.size() >= CM_WINDOW) begin
        if (window[0].completed) void'(window.pop_front());
        else clocks(32);
      end
      submit(desc, e);
      window.push_back(e);
      desc.opcode = OPC_READ;
      submit(desc, e);
      window.push_back(e);
      n++;
    end
  endtask

  static task commit_start_traffic();
    commit_traffic_stop = 1'b0;
    commit_traffic_running = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      fork
        automatic int unsigned channel = ch;
        begin
          commit_traffic_running++;
          commit_traffic(channel);
          commit_traffic_running--;
        end
      join_none
    end
  endtask

  static task commit_stop_traffic();
    commit_traffic_stop = 1'b1;
    clocks(1);
    while (commit_traffic_running != 0) clocks(16);
    wait_quiet(400_000);
  endtask

  static task wait_lun_read_started(int unsigned ch, int unsigned ce, int unsigned lun, longint unsigned done_before,
                                       string what);
    longint unsigned start = tb_top.cycle;
    while (tb_top.targets[ch][ce].lun[lun].ops_done[KIND_READ] == done_before && tb_top.cycle - start < 100_000) clocks(1);
    if (tb_top.targets[ch][ce].lun[lun].ops_done[KIND_READ] == done_before) begin
      fail($sformatf("%s: the array read never ended", what));
      give_up();
    end
  endtask

  // profile commit while a read of the old epoch is in data-out, then refusal and acceptance of bank changes
  static task test_commit();
    pnf_expect e;
    pnf_expect first_read;
    pnf_expect second_read;
    pnf_desc_t desc;
    logic [31:0] status;
    pnf_profile_t slow = commit_slow_profile();
    longint unsigned beats_at_commit;
    longint unsigned beats;
    longint unsigned dout_clocks;
    longint unsigned checked_before;
    longint unsigned reads_before;
    longint unsigned old_epoch_cycles;
    longint unsigned resets_before;

    hold_reset();
    set_nand_times(2000, 2000, 10_000);
    bring_up();

    desc = make_desc(OPC_PROGRAM, CM_CH, 0, 0, 20, 0, 9, 1'b1);
    run_one(desc, e);
    commit_start_traffic();
    clocks(5_000);

    // stage the slower profile in the shadow bank
    reg_expect(ch_reg(CM_CH, CH_STATUS), 0, 32'h2FF, "CH_STATUS before the first commit");
    reg_write(ch_reg(CM_CH, CH_COPY), 1);
    write_shadow_phases(CM_CH, slow);
    phy_set_profile(CM_CH, 1, slow);

    // commit in the middle of a read's data-out
    desc.opcode = OPC_READ;
    reads_before = tb_top.targets[CM_CH][0].lun[0].ops_done[KIND_READ];
    submit(desc, first_read);
    wait_lun_read_started(CM_CH, 0, 0, reads_before, "read before the commit");
    while (tb_top.targets[CM_CH][0].lun[0].column_beat < 1024) clocks(1);
    phy_dout(CM_CH, 0, 0, beats_at_commit, dout_clocks);
    reg_write(ch_reg(CM_CH, CH_COMMIT), 1);
    check(beats_at_commit >= 1024 && beats_at_commit < PAGE_BEATS - 1024,
          $sformatf("commit lands mid data-out (%0d of %0d beats moved)", beats_at_commit, PAGE_BEATS));
    hit("commit_during_dout");
    note($sformatf("ch %0d: epoch 1 committed at data-out beat %0d of the read of epoch 0", CM_CH, beats_at_commit));
    reg_read(ch_reg(CM_CH, CH_STATUS), status);
    check(status[7:0] == 1, $sformatf("CH_STATUS.EPOCH is %0d after the commit, expected 1", status[7:0]));
    check(status[CH_STATUS_SHADOW_BUSY], "SHADOW_BUSY is set while the read of epoch 0 is on the channel");

    // every bank change is refused while the old bank is busy
    reg_write(ch_reg(CM_CH, CH_COMMIT), 1, RESP_SLVERR);
    reg_write(ch_reg(CM_CH, CH_COPY), 1, RESP_SLVERR);
    reg_write(shadow_reg(CM_CH, BANK_T_RR), 99, RESP_SLVERR);
    reg_write(shadow_reg(CM_CH, phase_reg(CYC_DOUT, 0)), 32'h0905, RESP_SLVERR);
    reg_write(shadow_reg(CM_CH, BANK_ENTRY + 4 * EP_RETRY_READ), 32'h8000_0028, RESP_SLVERR);
    reg_write(shadow_reg(CM_CH, BANK_SEQ + 4 * 63), mi(8, 28'd10), RESP_SLVERR);
    reg_write(shadow_reg(CM_CH, BANK_RETRY + 4), 32'h0000_0055, RESP_SLVERR);
    check(!first_read.completed, "the refusals were seen while the read of epoch 0 was still running");
    hit("commit_refused_busy");
    reg_expect(ch_reg(CM_CH, CH_STATUS), 32'h201, 32'h2FF, "CH_STATUS after the refused writes");
    reg_expect(shadow_reg(CM_CH, BANK_T_RR), 8, 32'hFFFF, "shadow T_RR after a refused write");
    reg_expect(shadow_reg(CM_CH, phase_reg(CYC_DOUT, 0)), reset_phase(CYC_DOUT, 0), 32'h3FFF,
               "shadow PHASE[3][0] after a refused write");
    reg_expect(shadow_reg(CM_CH, BANK_ENTRY + 4 * EP_RETRY_READ), reset_entry(EP_RETRY_READ), 32'h8000_017F,
               "shadow ENTRY[8] after a refused write");
    reg_expect(shadow_reg(CM_CH, BANK_SEQ + 4 * 63), reset_mi(63), '1, "shadow SEQ[63] after a refused write");
    reg_expect(shadow_reg(CM_CH, BANK_RETRY + 4), 0, '1, "shadow RETRY[0][1] after a refused write");
    reg_expect(active_reg(CM_CH, phase_reg(CYC_DOUT, 0)), phase_value(slow, CYC_DOUT, 0), 32'h3FFF,
               "active PHASE[3][0] after the commit");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch != CM_CH) reg_expect(ch_reg(ch, CH_STATUS), 0, 32'h2FF, $sformatf("ch %0d CH_STATUS after a commit on ch %0d", ch, CM_CH));
    end

    // the read finishes under epoch 0 at the old data-out timing
    wait_done(first_read);
    phy_dout(CM_CH, 0, 0, beats, dout_clocks);
    check(beats == PAGE_BEATS && dout_clocks == PAGE_BEATS,
          $sformatf("read in flight at the commit: %0d beats in %0d clocks under epoch 0, expected %0d in %0d",
                    beats, dout_clocks, PAGE_BEATS, PAGE_BEATS));
    check(beats > beats_at_commit, "data-out went on in epoch 0 after the commit");
    phy_dout(CM_CH, 0, 1, beats, dout_clocks);
    check(beats == 0, $sformatf("%0d data-out beats of CE 0 carried epoch 1 before the next read", beats));

    note("read of epoch 0 completed");

    // the next read of the LUN runs under epoch 1 with two clocks per beat
    checked_before = phy_checked(CM_CH, 1);
    submit(desc, second_read);
    wait_done(second_read);
    phy_dout(CM_CH, 0, 1, beats, dout_clocks);
    check(beats == PAGE_BEATS && dout_clocks == 2 * PAGE_BEATS,
          $sformatf("read after the commit: %0d beats in %0d clocks under epoch 1, expected %0d in %0d",
                    beats, dout_clocks, PAGE_BEATS, 2 * PAGE_BEATS));
    check(phy_checked(CM_CH, 1) - checked_before >= PAGE_BEATS,
          $sformatf("PHY model checked %0d cycles of epoch 1 against the slower profile, expected %0d or more",
                    phy_checked(CM_CH, 1) - checked_before, PAGE_BEATS));

    // a program and its read-back under the slower profile
    desc = make_desc(OPC_PROGRAM, CM_CH, 0, 0, 20, 1, 9);
    submit(desc, e);
    wait_done(e);
    check_raw_page(desc, ref_model.page_history[pnf_ref_model::page_key(desc)][$].page);
    desc.opcode = OPC_READ;
    submit(desc, e);
    wait_done(e);

    // accepted again once the old bank has drained
    wait_shadow_free(CM_CH, status);
    check(status[7:0] == 1, $sformatf("CH_STATUS.EPOCH is %0d after the drain, expected 1", status[7:0]));
    note("bank 0 drained");

    // a die reset sent after the drain is a new command of epoch 1
    old_epoch_cycles = phy_checked(CM_CH, 0);
    checked_before = phy_checked(CM_CH, 1);
    submit(make_desc(OPC_RESET_LUN, CM_CH, 0, 0), e);
    wait_done(e);
    check(phy_checked(CM_CH, 0) == old_epoch_cycles,
          $sformatf("RESET_LUN after the drain: %0d bus cycles under epoch 0 and %0d under epoch 1, expected none under epoch 0",
                    phy_checked(CM_CH, 0) - old_epoch_cycles, phy_checked(CM_CH, 1) - checked_before));
    reg_write(shadow_reg(CM_CH, BANK_T_RR), 9);
    reg_expect(shadow_reg(CM_CH, BANK_T_RR), 9, 32'hFFFF, "shadow T_RR written after the drain");
    reg_write(ch_reg(CM_CH, CH_COPY), 1);
    reg_expect(shadow_reg(CM_CH, BANK_T_RR), 8, 32'hFFFF, "shadow T_RR after a copy");
    reg_expect(shadow_reg(CM_CH, phase_reg(CYC_DOUT, 0)), phase_value(slow, CYC_DOUT, 0), 32'h3FFF,
               "shadow PHASE[3][0] after a copy");
    reg_write(shadow_reg(CM_CH, BANK_TIMEOUT + 4 * TO_READ), CM_READ_TIMEOUT);
    phy_set_profile(CM_CH, 2, slow);
    reg_write(ch_reg(CM_CH, CH_COMMIT), 1);
    reg_expect(ch_reg(CM_CH, CH_STATUS), 2, 32'hFF, "CH_STATUS.EPOCH after the second commit");
    hit("commit_after_drain");

    // the copied profile runs in bank 0
    submit(desc, e);
    wait_done(e);
    phy_dout(CM_CH, 0, 2, beats, dout_clocks);
    check(beats == PAGE_BEATS && dout_clocks == 2 * PAGE_BEATS,
          $sformatf("read under epoch 2: %0d beats in %0d clocks, expected %0d in %0d", beats, dout_clocks,
                    PAGE_BEATS, 2 * PAGE_BEATS));

    // The scheduler sends this die reset itself, so it must take the epoch of this channel while
    // channel 0 stays in epoch 0.
    old_epoch_cycles = phy_checked(CM_CH, 0);
    checked_before = phy_checked(CM_CH, 2);
    resets_before = tb_top.targets[CM_CH][0].lun[0].ops_done[KIND_RESET];
    tb_top.targets[CM_CH][0].hang_next(0, KIND_READ);
    submit(desc, e);
    e.status_mask = '0;
    e.allow(ST_TIMEOUT);
    e.resolve_at_completion = 1'b0;
    wait_done(e, 200_000);
    submit(desc, e);
    wait_done(e);
    check(tb_top.targets[CM_CH][0].lun[0].ops_done[KIND_RESET] > resets_before,
          "no die reset reached the LUN after the busy timeout");
    check(phy_checked(CM_CH, 0) == old_epoch_cycles,
          $sformatf("die reset after the busy timeout: %0d bus cycles under epoch 0 and %0d under epoch 2, expected none under epoch 0",
                    phy_checked(CM_CH, 0) - old_epoch_cycles, phy_checked(CM_CH, 2) - checked_before));
    hit("commit_timeout_reset");

    commit_stop_traffic();
    check_ring_idle();
  endtask

  // retry steps of the sequence table section, at program counters the reset table leaves free
  localparam int unsigned RETRY_PC = 52;
  localparam int unsigned RESTORE_PC = 60;
  localparam logic [7:0] RETRY_OFFSET [4] = '{8'h00, 8'h0A, 8'h14, 8'h1E};

  static task write_shadow_retry(int unsigned ch, int unsigned ce, int unsigned lun);
    int unsigned index = 2 * ce + lun;
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RETRY_PC + 0)), mi(7, 28'h1_89EF));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RETRY_PC + 1)), mi(5, 28'(TO_FEATURE)));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RETRY_PC + 2)), mi(1, 28'h00));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RETRY_PC + 3)), mi(2, 28'h000));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RETRY_PC + 4)), mi(1, 28'h30));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RETRY_PC + 5)), mi(5, 28'(TO_READ)));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RETRY_PC + 6)), mi(4, 28'h100));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RETRY_PC + 7)), mi(0, 0));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RESTORE_PC + 0)), mi(7, 28'h2_89EF));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RESTORE_PC + 1)), mi(5, 28'(TO_FEATURE)));
    reg_write(shadow_reg(ch, BANK_SEQ + 4 * (RESTORE_PC + 2)), mi(0, 0));
    reg_write(shadow_reg(ch, BANK_ENTRY + 4 * EP_RETRY_READ), 32'h8000_0100 | RETRY_PC);
    reg_write(shadow_reg(ch, BANK_ENTRY + 4 * EP_RETRY_RESTORE), 32'h8000_0100 | RESTORE_PC);
    foreach (RETRY_OFFSET[step]) begin
      reg_write(shadow_reg(ch, BANK_RETRY + 20'h40 * index + 4 * step), RETRY_OFFSET[step]);
    end
    reg_write(shadow_reg(ch, BANK_RETRY_LEN), 3);
  endtask

  // a read that decodes only at retry step 2
  static task expect_retry_success(pnf_expect e);
    e.status_mask = '0;
    e.allow(ST_SUCCESS);
    e.resolve_at_completion = 1'b0;
    e.retry_steps = 2;
    e.max_corrected = 0;
    e.fail_map = 0;
  endtask

  // sequence-table and retry-table commits on one channel under traffic
  static task test_commit_tables();
    pnf_expect e;
    pnf_expect other;
    pnf_expect old_read;
    pnf_desc_t desc;
    logic [31:0] status;
    longint unsigned reads_before;
    pnf_nand_error_spec spec = new(200);
    pnf_fault fault;

    hold_reset();
    set_nand_times(2000, 2000, 10_000);
    bring_up();

    desc = make_desc(OPC_PROGRAM, CM_CH, 2, 0, 40, 0, 9);
    run_one(desc, e);
    commit_start_traffic();
    clocks(5_000);

    // read ID program changed to address 20h, which answers with the ONFI signature
    submit(make_desc(OPC_READ_ID, CM_CH, 1, 0), e);
    wait_done(e);
    reg_write(ch_reg(CM_CH, CH_COPY), 1);
    reg_write(shadow_reg(CM_CH, BANK_SEQ + 4 * 20), mi(2, 28'h220));
    phy_set_profile(CM_CH, 1, pnf_seq_default_pkg::default_profile());
    reg_write(ch_reg(CM_CH, CH_COMMIT), 1);
    reg_expect(active_reg(CM_CH, BANK_SEQ + 4 * 20), mi(2, 28'h220), '1, "active SEQ[20] after the commit");
    reg_expect(shadow_reg(CM_CH, BANK_SEQ + 4 * 20), reset_mi(20), '1, "shadow SEQ[20] after the commit");
    submit(make_desc(OPC_READ_ID, CM_CH, 1, 0), e);
    e.info = 32'h4946_4E4F;
    submit(make_desc(OPC_READ_ID, CM_CH + 1, 1, 0), other);
    wait_done(e);
    wait_done(other);
    hit("commit_sequence_table");
    note("READ_ID of the committed sequence table completed");

    // retry table: steps 1 to 3, only the offset of step 2 reads the page cleanly
    wait_shadow_free(CM_CH, status);
    reg_write(ch_reg(CM_CH, CH_COPY), 1);
    write_shadow_retry(CM_CH, 2, 0);
    spec.floor_errors = 0;
    spec.step = 1000;
    spec.right_offset = RETRY_OFFSET[2];
    tb_top.targets[CM_CH][2].set_errors(0, row_of(0, 40, 0), spec);
    fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    fault.has_errors = 1'b1;
    foreach (fault.bit_errors[k]) fault.bit_errors[k] = 200;

    // a read dispatched before the commit keeps the empty table of its epoch
    desc.opcode = OPC_READ;
    reads_before = tb_top.targets[CM_CH][2].lun[0].ops_done[KIND_READ];
    submit(desc, old_read);
    wait_lun_read_started(CM_CH, 2, 0, reads_before, "read before the retry-table commit");
    phy_set_profile(CM_CH, 2, pnf_seq_default_pkg::default_profile());
    reg_write(ch_reg(CM_CH, CH_COMMIT), 1);
    reg_read(ch_reg(CM_CH, CH_STATUS), status);
    check(status[7:0] == 2, $sformatf("CH_STATUS.EPOCH is %0d after the retry-table commit, expected 2", status[7:0]));
    check(status[CH_STATUS_SHADOW_BUSY], "SHADOW_BUSY is set while the read of epoch 1 is on the channel");
    reg_write(shadow_reg(CM_CH, BANK_RETRY + 20'h40 * 4 + 4), 32'h77, RESP_SLVERR);
    reg_write(shadow_reg(CM_CH, BANK_RETRY_LEN), 5, RESP_SLVERR);
    wait_done(old_read);
    note("read of epoch 1 completed");
    check(old_read.got_status == ST_UNCORRECTABLE,
          $sformatf("read of epoch 1 completed %s, expected UNCORRECTABLE without retries", status_name(old_read.got_status)));

    // reads of the new epoch retry up to the offset of step 2, then restore entry 0
    ref_model.retry_len[CM_CH] = 3;
    for (int n = 0; n < 2; n++) begin
      submit(desc, e);
      expect_retry_success(e);
      wait_done(e);
      clocks(2000);
      check(tb_top.targets[CM_CH][2].lun[0].features[8'h89] == 0,
            $sformatf("read offset is %02h after the retry loop, expected entry 0 (00h)",
                      tb_top.targets[CM_CH][2].lun[0].features[8'h89][7:0]));
    end
    hit("commit_retry_table");

    commit_stop_traffic();
    check_ring_idle();
  endtask

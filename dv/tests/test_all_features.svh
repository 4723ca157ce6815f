  localparam int unsigned AF_CH = 5;
  localparam int unsigned AF_RETRY_LEN = 7;
  localparam longint unsigned AF_SUSPEND_T_BERS = 40_000;
  localparam int unsigned AF_SEQ_WORDS = 128;

  // read, program, erase, retry read, pairing, both reselects and retry restore
  static int unsigned all_features_entries [8] = '{0, 1, 2, 8, 9, 12, 13, 14};

  // suspend and resume programs, retry tables and their length, loaded into the shadow bank and
  // committed once beside the reset contents
  static task all_features_load();
    bit [7:0] offsets[$];
    read_epochs();
    for (int i = 0; i < 8; i++) reg_write(shadow_reg(AF_CH, BANK_SEQ + 4 * (SUSPEND_PC + i)), suspend_mi(i));
    reg_write(shadow_reg(AF_CH, BANK_ENTRY + 4 * EP_SUSPEND), 32'h8000_0000 | SUSPEND_PC);
    reg_write(shadow_reg(AF_CH, BANK_ENTRY + 4 * EP_RESUME), 32'h8000_0000 | RESUME_PC);
    for (int ce = 0; ce < 4; ce++) begin
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, AF_RETRY_LEN);
        load_retry_table(AF_CH, ce, lun, offsets);
      end
    end
    set_retry_length(AF_CH, AF_RETRY_LEN);
    commit_channel(AF_CH);

    // the loaded programs sit beside every reset program, pairing and retry included
    reg_expect(active_reg(AF_CH, BANK_ENTRY + 4 * EP_SUSPEND), 32'h8000_0000 | SUSPEND_PC, '1, "active EP_SUSPEND");
    reg_expect(active_reg(AF_CH, BANK_ENTRY + 4 * EP_RESUME), 32'h8000_0000 | RESUME_PC, '1, "active EP_RESUME");
    foreach (all_features_entries[i]) begin
      int unsigned ep = all_features_entries[i];
      reg_expect(active_reg(AF_CH, BANK_ENTRY + 20'(4 * ep)), reset_entry(ep), '1, $sformatf("active ENTRY[%0d]", ep));
    end
    for (int pc = 0; pc < AF_SEQ_WORDS; pc++) begin
      if (pc >= SUSPEND_PC && pc < SUSPEND_PC + 8) continue;
      reg_expect(active_reg(AF_CH, BANK_SEQ + 20'(4 * pc)), reset_mi(pc), '1, $sformatf("active SEQ[%0d]", pc));
    end
  endtask

  // programs and read-backs on the other channels until commit_stop_traffic
  static task all_features_traffic();
    commit_traffic_stop = 1'b0;
    commit_traffic_running = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch == AF_CH) continue;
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

  static function longint unsigned all_features_dout_beats(int unsigned ce, int unsigned epoch);
    case (AF_CH)
      0: return tb_top.g_ch[0].u_phy.ce_dout_beats[ce][epoch];
      1: return tb_top.g_ch[1].u_phy.ce_dout_beats[ce][epoch];
      2: return tb_top.g_ch[2].u_phy.ce_dout_beats[ce][epoch];
      3: return tb_top.g_ch[3].u_phy.ce_dout_beats[ce][epoch];
      4: return tb_top.g_ch[4].u_phy.ce_dout_beats[ce][epoch];
      5: return tb_top.g_ch[5].u_phy.ce_dout_beats[ce][epoch];
      6: return tb_top.g_ch[6].u_phy.ce_dout_beats[ce][epoch];
      default: return tb_top.g_ch[7].u_phy.ce_dout_beats[ce][epoch];
    endcase
  endfunction

  // an erase of CE 1 with its own long busy time, suspended by one read and then by two reads
  // queued together
  static task all_features_suspend();
    pnf_nand_times slow = new();
    pnf_expect erase_entry;
    pnf_expect reads[$];
    pnf_expect e;
    lun_watch w;
    string what = $sformatf("ch %0d ce 1 erase suspension", AF_CH);

    slow.t_r = tb_top.phy_times[AF_CH].t_r;
    slow.t_prog = tb_top.phy_times[AF_CH].t_prog;
    slow.t_bers = AF_SUSPEND_T_BERS;
    tb_top.targets[AF_CH][1].times = slow;
    program_known(AF_CH, 1, 0, 10, 0);
    program_known(AF_CH, 1, 0, 11, 0);
    start_watch(AF_CH, 1, 0, w);

    submit(make_desc(OPC_ERASE, AF_CH, 1, 0, 20), erase_entry);
    wait_kind(AF_CH, 1, 0, KIND_ERASE);
    clocks(2000);
    submit(make_desc(OPC_READ, AF_CH, 1, 0, 10, 0, 9), e);
    wait_done(e);
    submit(make_desc(OPC_READ, AF_CH, 1, 0, 11, 0, 9), e, null, 0, 1'b0);
    reads.push_back(e);
    submit(make_desc(OPC_READ, AF_CH, 1, 0, 10, 0, 9), e);
    reads.push_back(e);
    foreach (reads[i]) wait_done(reads[i]);
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;

    // The two queued reads share a suspension only when a second buffer is free in time, and the
    // other CEs of the channel hold buffers meanwhile, so they may take one suspension each.
    check(w.reads.size() == 3, $sformatf("%s: %0d reads reached the lun, expected 3", what, w.reads.size()));
    if (w.reads.size() == 3) begin
      check(w.reads[0].suspension == 1 && w.reads[1].suspension == 2 && w.reads[2].suspension inside {2, 3},
            $sformatf("%s: reads ran in suspensions %0d, %0d and %0d, expected 1, 2 and 2 or 3", what,
                      w.reads[0].suspension, w.reads[1].suspension, w.reads[2].suspension));
      check_resumes(w, w.reads[2].suspension, what);
    end
    check(w.op_ends.size() == 1 && w.reads.size() == 3 && w.op_ends[0] > w.reads[2].at,
          $sformatf("%s: the erase ended once, after every read", what));
    check(erase_entry.got_status == ST_SUCCESS, $sformatf("%s: the erase completed %s", what,
                                                          status_name(erase_entry.got_status)));
    check(!tb_top.targets[AF_CH][1].page_written(0, row_of(0, 20, 0)), $sformatf("%s: block 20 erased", what));
    note($sformatf("%s: %0d suspensions, %0d resumes", what, w.suspensions,
                   tb_top.targets[AF_CH][1].lun[0].resume_commands));
    hit("all_features_suspend");
  endtask

  // A read of one CE whose failed slots decode near the right offset. The data-out is counted on
  // its own CE, because the other CEs of the channel move data at the same time.
  static task all_features_retry(int unsigned ce, int unsigned lun, int unsigned block, int unsigned t_level,
                                 int unsigned counts[SLOTS_PER_PAGE], bit [7:0] right, bit scramble,
                                 int unsigned expected_steps);
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_READ, AF_CH, ce, lun, block, 0, t_level, scramble);
    int unsigned epoch = channel_epoch[AF_CH];
    longint unsigned beats;
    longint unsigned want_beats;
    string what = $sformatf("ch %0d ce %0d lun %0d retry at t %0d", AF_CH, ce, lun, T_STEP * t_level);

    program_page(AF_CH, ce, lun, block, 0, t_level, scramble);
    inject_retry_errors(desc, counts, right, 3, 8);
    start_log(AF_CH, ce);
    beats = all_features_dout_beats(ce, epoch);
    submit(desc, e);
    wait_done(e, 600_000);
    beats = all_features_dout_beats(ce, epoch) - beats;

    check(e.retry_steps == expected_steps, $sformatf("%s: reference model predicts step %0d, the case was built for %0d",
                                                     what, e.retry_steps, expected_steps));
    if (e.retry_steps > 0) begin
      check_offset_writes(AF_CH, ce, lun, e.retry_bank, epoch, e.retry_steps, what);
      check(count_events(AF_CH, ce, 8'h30, lun) == e.retry_steps + 1,
            $sformatf("%s: %0d array reads on the bus, expected %0d", what, count_events(AF_CH, ce, 8'h30, lun),
                      e.retry_steps + 1));
      want_beats = PAGE_BEATS + PAGE_BEATS / SLOTS_PER_PAGE * e.reread_slots;
      check(beats == want_beats, $sformatf("%s: %0d data-out beats, expected a page and %0d re-read slots (%0d)", what,
                                           beats, e.reread_slots, want_beats));
      hit($sformatf("retry_steps_%0d", e.retry_steps));
    end
    note($sformatf("%s: status %s, %0d retry steps", what, status_name(e.got_status), e.retry_steps));
    tb_top.targets[AF_CH][ce].log_events = 1'b0;
    clear_errors(desc);
  endtask

  // an erase pair of two programmed blocks on CE 0, which has no suspension
  static task all_features_erase_pair();
    no_suspension(AF_CH, 0);
    pairs_erase(AF_CH, 0, 0, 40);
  endtask

  static task test_all_features();
    int unsigned counts_step3[SLOTS_PER_PAGE];
    int unsigned counts_step2[SLOTS_PER_PAGE];
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    all_features_load();
    pairs_logs[AF_CH] = new();
    pairs_logs[AF_CH].ch = AF_CH;
    fork
      watch_bus(pairs_logs[AF_CH]);
    join_none
    all_features_traffic();

    // erase pair, suspension and two retry loops at once
    slot_counts(counts_step3, 20, 16'h0024, 200);
    slot_counts(counts_step2, 12, 16'h8001, 200);
    fork
      all_features_erase_pair();
      all_features_suspend();
      all_features_retry(2, 0, 10, 9, counts_step3, 8'h30, 1'b0, 3);
      all_features_retry(3, 1, 11, 2, counts_step2, 8'h20, 1'b1, 2);
    join

    // program and read pairs need both buffers, so they run alone on the channel
    pairs_program_read(AF_CH, 0, 0, 30, 0, 1'b1);

    pairs_logs[AF_CH].stop = 1'b1;
    commit_stop_traffic();
    check_error_counts();
    check_ring_idle();
  endtask

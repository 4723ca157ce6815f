  localparam int unsigned RETRY_MATE_PC = 80;
  localparam int unsigned RETRY_MATE_CE = 1;
  localparam int unsigned RETRY_MATE_STEPS = 6;

  typedef enum {
    MATE_IN_LOOP,
    MATE_ENDS_DATA_OUT,
    MATE_IN_RESTORE
  } retry_mate_when_e;

  // R/B# of the CE from the end of the suspend busy time to the read's 00h
  class retry_mate_rb;
    bit told_ready[$];
    bit stop;
  endclass

  static longint unsigned retry_mate_worst;
  static string retry_mate_worst_where;
  static int unsigned retry_mate_rounds;

  // suspend and resume programs beside a LUN-scope retry program (D5h), in both banks
  static task retry_mate_programs(int unsigned ch);
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 8; i++) reg_write(shadow_reg(ch, BANK_SEQ + 4 * (SUSPEND_PC + i)), suspend_mi(i));
      reg_write(shadow_reg(ch, BANK_ENTRY + 4 * EP_SUSPEND), 32'h8000_0000 | SUSPEND_PC);
      reg_write(shadow_reg(ch, BANK_ENTRY + 4 * EP_RESUME), 32'h8000_0000 | RESUME_PC);
      owed_retry_program(ch, RETRY_MATE_PC, 1'b0);
      owed_tables(ch, 8'h00);
      if (pass == 0) commit_channel(ch);
    end
  endtask

  // The CE mate's retry reads send 00h on the same CE, so the read's own 00h is taken as the last
  // one on the CE at or before the clock the NAND model saw it.
  static function void retry_mate_hold(bus_log log, int unsigned ce, longint unsigned read_at, bit mate_busy,
                                          string what);
    int start = -1;
    foreach (log.cycles[i]) begin
      if (log.cycles[i].kind == CYC_CMD && log.cycles[i].ce == ce && log.cycles[i].value == 8'h00
          && log.cycles[i].at <= read_at) begin
        start = i;
      end
    end
    if (start < 0) begin
      fail($sformatf("%s: the read's 00h is not in the bus log", what));
      return;
    end
    check(status_read_before(log, start, ce, 0),
          $sformatf("%s: the read's 00h does not follow the confirming 78h status read at once", what));
    for (int a = 1; a <= 5; a++) check(is_cycle(log, start + a, CYC_ADDR, ce), $sformatf("%s: address cycle %0d of the read", what, a));
    check(is_cycle(log, start + 6, CYC_CMD, ce) && log.cycles[start + 6].value == 8'h30,
          $sformatf("%s: 30h does not follow the read's address", what));
    if (mate_busy) begin
      check(status_read_before(log, start - 5, ce, 0),
            $sformatf("%s: with the ce mate busy, the ready poll does not precede the confirming status read at once", what));
    end
  endfunction

  // A busy time that the CE mate started less than t_wb before the suspend busy ended may not be on
  // R/B# yet, so R/B# can show the end of the suspension and no poll is needed.
  static task retry_mate_watch_rb(int unsigned ch, int unsigned ce, retry_mate_rb r);
    pnf_nand_lun die = tb_top.targets[ch][ce].lun[0];
    longint unsigned readies = die.ops_done[KIND_SUSPEND];
    longint unsigned last_read = die.read_started_at;
    bit watching = 1'b0;
    while (!r.stop) begin
      @(posedge tb_top.clk);
      if (die.ops_done[KIND_SUSPEND] != readies) begin
        readies = die.ops_done[KIND_SUSPEND];
        r.told_ready.push_back(1'b0);
        watching = 1'b1;
      end
      if (die.read_started_at != last_read) begin
        last_read = die.read_started_at;
        watching = 1'b0;
      end
      if (watching && tb_top.phy_rb_n[ch][ce]) r.told_ready[$] = 1'b1;
    end
  endtask

  // LUN 0 erases, LUN 1 of the same CE runs a six-step retry loop, and a read to LUN 0 arrives at
  // a point of the loop chosen by when and position
  static task retry_mate_round(int unsigned ch, retry_mate_when_e when, int unsigned position);
    int unsigned ce = RETRY_MATE_CE;
    int unsigned counts[SLOTS_PER_PAGE];
    pnf_desc_t mate_desc = make_desc(OPC_READ, ch, ce, 1, 16, 0, 9);
    pnf_nand_lun die = tb_top.targets[ch][ce].lun[0];
    pnf_nand_event_t found[$];
    pnf_expect erase_entry;
    pnf_expect mate_read;
    pnf_expect read;
    lun_watch w;
    retry_mate_rb rb = new();
    bus_log log = new();
    longint unsigned beats;
    longint unsigned sent_at;
    longint unsigned latency;
    int unsigned epoch;
    string what = $sformatf("ch %0d ce %0d read to lun 0 %s %0d of the lun 1 loop", ch, ce,
                            when == MATE_IN_LOOP ? "after feature write" :
                            when == MATE_ENDS_DATA_OUT ? "at data beat" : "after feature write", position);

    program_page(ch, ce, 0, 10, 0, 9);
    program_page(ch, ce, 1, 16, 0, 9);
    set_lun_limits(ch, ce, 0, 3, 1);
    slot_counts(counts, 6, 16'h0C30, 300);
    inject_retry_errors(mate_desc, counts, 8'h60, 0, 8);
    tb_top.phy_times[ch].t_bers = 90_000;
    tb_top.phy_times[ch].t_feat = 2500;
    start_log(ch, ce);
    epoch = channel_epoch[ch];
    start_watch(ch, ce, 0, w);
    log.ch = ch;
    fork
      watch_bus(log);
      retry_mate_watch_rb(ch, ce, rb);
    join_none

    submit(make_desc(OPC_ERASE, ch, ce, 0, 30), erase_entry);
    wait_kind(ch, ce, 0, KIND_ERASE);
    clocks(1000);
    beats = tb_top.data_beats[ch];
    submit(mate_desc, mate_read);

    // place the read
    if (when == MATE_ENDS_DATA_OUT) wait_data_beats(ch, beats, position);
    else wait_offset_writes(ch, ce, position, 200_000);
    check(die.kind == KIND_ERASE, $sformatf("%s: the erase was not running when the read was sent", what));
    submit(make_desc(OPC_READ, ch, ce, 0, 10, 0, 9), read);
    sent_at = model_now(ch);
    wait_done(read, 400_000);
    wait_done(mate_read, 400_000);
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;
    log.stop = 1'b1;
    rb.stop = 1'b1;

    // the mate's loop
    check(mate_read.retry_steps == RETRY_MATE_STEPS,
          $sformatf("%s: reference model predicts step %0d, the case was built for %0d", what, mate_read.retry_steps,
                    RETRY_MATE_STEPS));
    if (mate_read.retry_steps >= 0) check_offset_writes(ch, ce, 1, mate_read.retry_bank, epoch, mate_read.retry_steps, what);
    offset_writes(ch, ce, found);
    foreach (found[i]) begin
      check(found[i].cmd == 8'hD5 && found[i].lun == 1,
            $sformatf("%s: feature write %0d is %02hh to lun %0d, expected D5h to lun 1", what, i, found[i].cmd,
                      found[i].lun));
    end

    // the read's suspension and its latency
    note($sformatf("%s: read sent at %0d, suspend busy ended at %0d, 00h at %0d", what, sent_at, die.suspend_ready_at,
                   die.read_started_at));
    check(w.op_ends.size() == 1, $sformatf("%s: the erase ended %0d times, expected once", what, w.op_ends.size()));
    if (w.suspensions != 1 || w.reads.size() != 1 || w.reads[0].suspension != 1) begin
      fail($sformatf("%s: %0d suspensions took effect and %0d reads reached the lun, expected the read inside one suspension (00h %0d clocks after the read was sent)",
                     what, w.suspensions, w.reads.size(), die.read_started_at - sent_at));
    end else begin
      check_resumes(w, 1, what);
      latency = die.read_started_at - die.suspend_ready_at;
      check(die.read_started_at > die.suspend_ready_at, $sformatf("%s: 00h before the suspend busy ended", what));
      check(latency < SUSPEND_LATENCY_LIMIT, $sformatf("%s: 00h %0d clocks after the suspend busy ended", what, latency));
      retry_mate_hold(log, ce, die.read_started_at, w.mate_busy_at_ready[$] && !rb.told_ready[$], what);
      note($sformatf("%s: %0d clocks from the suspend busy end to 00h, %0d from the read's doorbell, ce mate %s at the ready end, r/b# %s",
                     what, latency, die.read_started_at - sent_at, w.mate_busy_at_ready[$] ? "busy" : "idle",
                     rb.told_ready[$] ? "rose before the 00h" : "stayed low until the 00h"));
      retry_mate_rounds++;
      if (latency >= retry_mate_worst) begin
        retry_mate_worst = latency;
        retry_mate_worst_where = $sformatf("ch %0d", ch);
      end
    end
    clear_errors(mate_desc);
    tb_top.targets[ch][ce].log_events = 1'b0;
    tb_top.phy_times[ch].t_bers = 5000;
    tb_top.phy_times[ch].t_feat = 200;
    hit($sformatf("suspend_retry_mate_%s", when.name()));
  endtask

  static task test_suspend_retry_mate();
    hold_reset();
    set_nand_times(4000, 2500, 5000);
    bring_up();
    read_epochs();
    for (int ch = 0; ch < NUM_CH; ch++) retry_mate_programs(ch);
    retry_mate_worst = 0;
    retry_mate_rounds = 0;
    retry_mate_worst_where = "none";

    fork
      retry_mate_round(0, MATE_IN_LOOP, 1);
      retry_mate_round(1, MATE_IN_LOOP, 3);
      retry_mate_round(2, MATE_ENDS_DATA_OUT, 3400);
      retry_mate_round(3, MATE_ENDS_DATA_OUT, 4000);
      retry_mate_round(4, MATE_ENDS_DATA_OUT, 4300);
      retry_mate_round(5, MATE_ENDS_DATA_OUT, 4500);
      retry_mate_round(6, MATE_IN_RESTORE, 6);
      retry_mate_round(7, MATE_IN_RESTORE, 7);
    join
    wait_quiet(400_000);
    $display("SUSPEND_LATENCY retry mate: worst %0d clocks (%s) over %0d rounds with the erase suspended, of 8, limit %0d",
             retry_mate_worst, retry_mate_worst_where, retry_mate_rounds, SUSPEND_LATENCY_LIMIT);
    check_error_counts();
    check_ring_idle();
  endtask

  localparam int unsigned SWEEP_ROUNDS = 14;
  localparam int SWEEP_FIRST_OFFSET = -6;
  localparam int SWEEP_STEP = 3;

  typedef enum int {
    SWEEP_SUSPENDED,
    SWEEP_CYCLE_AT_END,
    SWEEP_NO_CYCLE,
    SWEEP_AFTER
  } sweep_case_e;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
  } sweep_burst_t;

  // clock of the last read beat that brought each submission ring entry
  static longint unsigned sweep_fetched [int unsigned];
  static bit sweep_monitor_stop;
  static bit sweep_mate_stop [NUM_CH];
  static int unsigned sweep_counts [string][4];
  static longint unsigned sweep_worst [string];
  static longint sweep_latest_cycle [string];

  static task sweep_fetch_monitor();
    sweep_burst_t pending[$];
    while (!sweep_monitor_stop) begin
      @(posedge tb_top.clk);
      if (tb_top.m_axi_arvalid && tb_top.m_axi_arready && longint'(tb_top.m_axi_araddr) >= SQ_BASE
          && longint'(tb_top.m_axi_araddr) < SQ_BASE + sq_entries * SQ_ENTRY_BYTES) begin
        pending.push_back('{id: tb_top.m_axi_arid, addr: tb_top.m_axi_araddr, beats: tb_top.m_axi_arlen + 1});
      end
      if (tb_top.m_axi_rvalid && tb_top.m_axi_rready && tb_top.m_axi_rlast) begin
        foreach (pending[i]) begin
          if (pending[i].id != tb_top.m_axi_rid) continue;
          for (longint unsigned a = pending[i].addr; a < pending[i].addr + pending[i].beats * HOST_WORD_BYTES;
               a += SQ_ENTRY_BYTES) begin
            sweep_fetched[int'((a - SQ_BASE) / SQ_ENTRY_BYTES)] = tb_top.cycle;
          end
          pending.delete(i);
          break;
        end
      end
    end
  endtask

  // erases that keep the ce mate busy, so that ready comes from 78h polls
  static task sweep_mate(int unsigned ch);
    pnf_nand_lun mate = tb_top.targets[ch][0].lun[1];
    int unsigned block = 0;
    while (!sweep_mate_stop[ch]) begin
      pnf_expect e;
      submit(make_desc(OPC_ERASE, ch, 0, 1, 300 + block % 64), e);
      wait_kind(ch, 0, 1, KIND_ERASE, 400_000);
      mate.busy_until = model_now(ch) + 20_000;
      wait_done(e, 400_000);
      block++;
    end
  endtask

  // first 78h status read of the lun that starts at or after a clock, as the index of its status cycle
  static function int status_read_after(bus_log log, int unsigned ce, int unsigned lun, longint unsigned from);
    for (int i = 0; i + 4 < log.cycles.size(); i++) begin
      if (log.cycles[i].at < from || !is_cycle(log, i, CYC_CMD, ce) || log.cycles[i].value != 8'h78) continue;
      if (status_read_before(log, i + 5, ce, lun)) return i + 4;
    end
    return -1;
  endfunction

  // rounds on ce 0 lun 0 of one channel, the op's end set at offsets from the read's arrival
  static task sweep_channel(int unsigned ch, bit erase, int unsigned position);
    string kind_name = erase ? "erase" : "program";
    pnf_nand_lun die = tb_top.targets[ch][0].lun[0];
    lun_watch w;
    bus_log log = new();
    bit mate_busy = ch % 2 == 1;

    program_known(ch, 0, 0, 10, 0);
    tb_top.phy_times[ch].t_bers = 200_000;
    tb_top.phy_times[ch].t_prog = 200_000;
    if (mate_busy) begin
      sweep_mate_stop[ch] = 1'b0;
      fork
        sweep_mate(ch);
      join_none
    end
    start_watch(ch, 0, 0, w);
    log.ch = ch;
    fork
      watch_bus(log);
    join_none

    for (int r = 0; r < SWEEP_ROUNDS; r++) begin
      string what = $sformatf("ch %0d %s round %0d", ch, kind_name, r);
      int offset = (r == 0) ? 3000 : (r == 1) ? 600 : SWEEP_FIRST_OFFSET + SWEEP_STEP * (4 * (r - 2) + position);
      bit failing = r % 2 == 1;
      pnf_desc_t desc = make_desc(erase ? OPC_ERASE : OPC_PROGRAM, ch, 0, 0, 100 + r, 0, 9);
      pnf_expect op_entry;
      pnf_expect e;
      longint unsigned start_cycle;
      longint unsigned end_at;
      longint unsigned arrival;
      longint unsigned suspend_at;
      int unsigned index;
      int unsigned suspensions = w.suspensions;
      int unsigned suspends = die.suspend_commands;
      int unsigned resumes = die.resume_commands;
      int unsigned reads = w.reads.size();
      int unsigned ends = w.op_ends.size();
      int final_status;
      sweep_case_e outcome;

      if (failing && erase) begin
        tb_top.targets[ch][0].fail_erase(0, row_of(0, desc.block, 0));
        ref_model.fault_at(pnf_ref_model::block_key(desc)).erase_fail = 1'b1;
      end else if (failing) begin
        tb_top.targets[ch][0].fail_program(0, row_of(0, desc.block, 0));
        ref_model.fault_at(pnf_ref_model::page_key(desc)).program_fail = 1'b1;
      end
      submit(desc, op_entry);
      wait_kind(ch, 0, 0, erase ? KIND_ERASE : KIND_PROGRAM, 200_000);
      clocks(300 + $urandom_range(200));

      // the read, and the op's end placed against its arrival
      log.cycles.delete();
      start_cycle = tb_top.cycle;
      submit(make_desc(OPC_READ, ch, 0, 0, 10, 0, 9), e);
      index = (sq_tail + sq_entries - 1) % sq_entries;
      if (offset <= 0) die.busy_until = model_now(ch) + 1;
      while (!(sweep_fetched.exists(index) && sweep_fetched[index] >= start_cycle)) clocks(1);
      arrival = model_now(ch) - (tb_top.cycle - sweep_fetched[index]);
      if (offset > 0) die.busy_until = model_now(ch) + offset;
      end_at = die.busy_until;
      wait_done(e, 400_000);
      wait_done(op_entry, 400_000);

      clocks(50);
      check(w.reads.size() == reads + 1, $sformatf("%s: %0d reads reached the lun, expected 1", what,
                                                   w.reads.size() - reads));
      check(w.op_ends.size() == ends + 1, $sformatf("%s: the op ended %0d times, expected once", what,
                                                    w.op_ends.size() - ends));
      if (w.reads.size() != reads + 1 || w.op_ends.size() != ends + 1) continue;

      // outcome of the round
      if (w.suspensions != suspensions) outcome = SWEEP_SUSPENDED;
      else if (die.suspend_commands != suspends) outcome = SWEEP_CYCLE_AT_END;
      else if (arrival <= end_at) outcome = SWEEP_NO_CYCLE;
      else outcome = SWEEP_AFTER;
      suspend_at = 0;
      foreach (log.cycles[i]) begin
        if (is_cycle(log, i, CYC_CMD, 0) && log.cycles[i].value == SUSPEND_CMD) begin
          suspend_at = log.cycles[i].at;
          break;
        end
      end
      note($sformatf("%s: read arrived at %0d, op busy end set to %0d (%0d after arrival), ended at %0d, 61h at %0d (%0d after the end), %s",
                     what, arrival, end_at, longint'(end_at) - longint'(arrival), w.op_ends[$], suspend_at,
                     (suspend_at == 0) ? 0 : longint'(suspend_at) - longint'(w.op_ends[$]), outcome.name()));

      if (outcome == SWEEP_SUSPENDED) begin
        longint unsigned latency = die.read_started_at - die.suspend_ready_at;
        check(w.suspensions == suspensions + 1 && die.resume_commands == resumes + 1,
              $sformatf("%s: %0d suspensions and %0d resumes, expected one each", what, w.suspensions - suspensions,
                        die.resume_commands - resumes));
        check(die.read_started_at > die.suspend_ready_at && latency < SUSPEND_LATENCY_LIMIT,
              $sformatf("%s: 00h %0d clocks after the suspend busy ended", what, latency));
        check(w.reads[$].at < w.op_ends[$], $sformatf("%s: the read ran after the op had ended", what));
        if (latency > sweep_worst[kind_name]) sweep_worst[kind_name] = latency;
      end else begin
        check(die.resume_commands == resumes, $sformatf("%s: %0d resumes with nothing suspended", what,
                                                        die.resume_commands - resumes));
        check(w.reads[$].at > w.op_ends[$], $sformatf("%s: the read's 00h at %0d, before the op ended at %0d", what,
                                                      w.reads[$].at, w.op_ends[$]));
      end

      // no suspend cycle once a status read has seen the op ended
      final_status = status_read_after(log, 0, 0, w.op_ends[$]);
      check(final_status >= 0, $sformatf("%s: no 78h status read of the lun after the op ended", what));
      if (final_status >= 0) begin
        for (int i = final_status; i < log.cycles.size(); i++) begin
          check(!(is_cycle(log, i, CYC_CMD, 0) && log.cycles[i].value == SUSPEND_CMD),
                $sformatf("%s: 61h at %0d, after the status read at %0d that found the op ended", what,
                          log.cycles[i].at, log.cycles[final_status].at));
        end
      end
      if (outcome == SWEEP_CYCLE_AT_END && longint'(suspend_at) - longint'(w.op_ends[$]) > sweep_latest_cycle[kind_name]) begin
        sweep_latest_cycle[kind_name] = longint'(suspend_at) - longint'(w.op_ends[$]);
      end
      sweep_counts[kind_name][outcome]++;
      hit($sformatf("sweep_%s_%s", kind_name, outcome.name()));
    end

    if (mate_busy) sweep_mate_stop[ch] = 1'b1;
    log.stop = 1'b1;
    w.stop = 1'b1;
  endtask

  static task test_suspend_sweep();
    suspend_setup();
    for (int k = 0; k < 4; k++) begin
      sweep_counts["erase"][k] = 0;
      sweep_counts["program"][k] = 0;
    end
    sweep_worst["erase"] = 0;
    sweep_worst["program"] = 0;
    sweep_latest_cycle["erase"] = -1_000_000;
    sweep_latest_cycle["program"] = -1_000_000;
    sweep_monitor_stop = 1'b0;
    fork
      sweep_fetch_monitor();
    join_none

    // the completion poller is a child of this process too, so wait fork runs in a block of its own
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            sweep_channel(channel, channel < NUM_CH / 2, channel % (NUM_CH / 2));
          join_none
        end
        wait fork;
      end
    join
    wait_quiet(400_000);
    sweep_monitor_stop = 1'b1;

    foreach (sweep_counts[name]) begin
      $display("SUSPEND_SWEEP %s: %0d suspended, %0d with a 61h that found the op ended (started %0d clocks after the end at the latest), %0d with no suspend cycle, %0d arrived after the end, worst latency %0d clocks",
               name, sweep_counts[name][SWEEP_SUSPENDED], sweep_counts[name][SWEEP_CYCLE_AT_END],
               sweep_latest_cycle[name], sweep_counts[name][SWEEP_NO_CYCLE], sweep_counts[name][SWEEP_AFTER],
               sweep_worst[name]);
      check(sweep_counts[name][SWEEP_NO_CYCLE] != 0,
            $sformatf("%s sweep: no round ended the op between the read's arrival and its suspend cycle", name));
      check(sweep_counts[name][SWEEP_SUSPENDED] != 0, $sformatf("%s sweep: no round suspended the op", name));
    end
    check_ring_idle();
  endtask

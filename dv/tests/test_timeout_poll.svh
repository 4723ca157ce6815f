  localparam int unsigned TIMEOUT_POLL_INTERVAL = 200;
  localparam int unsigned TIMEOUT_ERASE_BASE = 20_000;
  localparam int unsigned TIMEOUT_CONFIRM_CLOCKS = 16;

  // The specification gives no figure for the automatic reset's dispatch after a timeout, so the
  // test allows it this many clocks before its FFh must be on the bus.
  localparam int unsigned TIMEOUT_RESET_SLACK = 64;

  // longest 78h status read of a lun in the log, from its 78h to the start of its status cycle
  static function longint unsigned poll_span(bus_log log, int unsigned ce);
    longint unsigned span = 0;
    for (int i = 0; i + 4 < log.cycles.size(); i++) begin
      if (is_cycle(log, i, CYC_CMD, ce) && log.cycles[i].value == 8'h78 && is_cycle(log, i + 4, CYC_STAT, ce)
          && log.cycles[i + 4].at - log.cycles[i].at > span) begin
        span = log.cycles[i + 4].at - log.cycles[i].at;
      end
    end
    return span;
  endfunction

  // An erase on lun 0 of ce 0 never ends. With the ce mate programming, ready comes from 78h polls
  // every 200 clocks, and the erase timeout is placed at another point of the poll interval on each
  // channel. Without the mate, R/B# tells and the timeout has no poll to wait for.
  static task timeout_poll_channel(int unsigned ch, bit mate_busy);
    int unsigned timeout = TIMEOUT_ERASE_BASE + 50 * ch;
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    string what = $sformatf("ch %0d (%s)", ch, mate_busy ? "78h polls" : "R/B#");
    bus_log log = new();
    pnf_expect stuck;
    pnf_expect mate;
    int confirm = -1;
    int reset = -1;
    longint unsigned deadline;
    longint unsigned late_limit;
    longint unsigned last_poll = 0;
    int unsigned polls = 0;

    profile.poll_interval = 16'(TIMEOUT_POLL_INTERVAL);
    profile.timeout[TO_ERASE] = 24'(timeout);
    commit_profile(ch, profile);
    tb_top.phy_times[ch].t_prog = 400_000;
    tb_top.targets[ch][0].hang_next(0, KIND_ERASE);
    log.ch = ch;
    fork
      watch_bus(log);
    join_none

    if (mate_busy) begin
      submit(make_desc(OPC_PROGRAM, ch, 0, 1, 20, 0, 9), mate);
      only(mate, ST_ABORTED_BY_RESET);
      wait_kind(ch, 0, 1, KIND_PROGRAM, 200_000);
    end
    submit(make_desc(OPC_ERASE, ch, 0, 0, 30), stuck);
    only(stuck, ST_TIMEOUT);
    wait_done(stuck, 200_000);
    if (mate_busy) wait_done(mate, 200_000);
    clocks(50);
    log.stop = 1'b1;

    // the erase's D0h, its polls and the die reset
    foreach (log.cycles[i]) begin
      if (confirm < 0 && is_cycle(log, i, CYC_CMD, 0) && log.cycles[i].value == 8'hD0) confirm = i;
      if (confirm >= 0 && reset < 0 && is_cycle(log, i, CYC_CMD, 0) && log.cycles[i].value == 8'hFF) reset = i;
    end
    if (confirm < 0 || reset < 0) begin
      fail($sformatf("%s: the bus log holds no D0h (%0d) or no FFh after it (%0d)", what, confirm, reset));
      return;
    end
    for (int i = confirm; i < reset; i++) begin
      if (is_cycle(log, i, CYC_CMD, 0) && log.cycles[i].value == 8'h78 && status_read_before(log, i + 5, 0, 0)) begin
        polls++;
        last_poll = log.cycles[i].at;
      end
    end

    // The count starts at the latest after D0h and t_wb. A poll under way at the deadline is
    // finished, which can make the timeout late by one poll interval and one poll segment.
    deadline = log.cycles[confirm].at + TIMEOUT_CONFIRM_CLOCKS + profile.t_wb + timeout;
    late_limit = deadline + (mate_busy ? TIMEOUT_POLL_INTERVAL + poll_span(log, 0) + 16 : 0) + TIMEOUT_RESET_SLACK;
    note($sformatf("%s: D0h at %0d, timeout %0d, %0d polls of lun 0, last at %0d, FFh at %0d (%0d after the D0h)",
                   what, log.cycles[confirm].at, timeout, polls, last_poll, log.cycles[reset].at,
                   log.cycles[reset].at - log.cycles[confirm].at));
    check(log.cycles[reset].at >= log.cycles[confirm].at + timeout,
          $sformatf("%s: FFh %0d clocks after the D0h, before the timeout of %0d", what,
                    log.cycles[reset].at - log.cycles[confirm].at, timeout));
    check(log.cycles[reset].at <= late_limit,
          $sformatf("%s: FFh %0d clocks after the D0h, past the bound of %0d", what,
                    log.cycles[reset].at - log.cycles[confirm].at, late_limit - log.cycles[confirm].at));
    if (mate_busy) begin
      check(polls * TIMEOUT_POLL_INTERVAL >= timeout / 2, $sformatf("%s: only %0d polls of lun 0 in the busy wait", what,
                                                                   polls));
      check(last_poll <= deadline + TIMEOUT_POLL_INTERVAL,
            $sformatf("%s: a poll of lun 0 started %0d clocks after the deadline", what, last_poll - deadline));
      hit("timeout_during_polls");
    end else begin
      check(polls == 0, $sformatf("%s: %0d polls of lun 0 with R/B# free to tell", what, polls));
      hit("timeout_on_rb");
    end
    tb_top.phy_times[ch].t_prog = 2500;
  endtask

  static task test_timeout_poll();
    hold_reset();
    set_nand_times(1500, 2500, 5000);
    bring_up();
    fork
      timeout_poll_channel(0, 1'b1);
      timeout_poll_channel(1, 1'b1);
      timeout_poll_channel(2, 1'b1);
      timeout_poll_channel(3, 1'b1);
      timeout_poll_channel(4, 1'b0);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

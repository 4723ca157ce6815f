  localparam int unsigned TR_CE = 0;
  localparam int unsigned TR_BLOCK = 12;
  localparam int unsigned TR_RETRY_PC = 52;
  localparam bit [7:0] TR_ENTRY0 = 8'h04;
  localparam int unsigned TR_GAP_STEP = 2;
  localparam longint unsigned TR_FEATURE_BUSY = 1000;
  localparam longint unsigned TR_ERASE_BUSY = 25_000;

  // The erase timeout starts counting after the D0h cycle and t_wb, up to this many clocks after
  // the D0h cycle starts.
  localparam int unsigned TR_COUNT_START = 48;
  localparam int unsigned TR_MARGIN = 24;

  static int unsigned timeout_retry_between;

  typedef struct {
    longint unsigned at;
    longint unsigned last;
    pnf_cyc_type_e   kind;
    bit [7:0]        value;
  } ce_cycle_t;

  // bus cycles of one CE, a run of data-out cycles as one entry with its first and last clock
  class ce_log;
    int unsigned ch;
    int unsigned ce;
    ce_cycle_t   cycles[$];
    bit          stop;
  endclass

  static task watch_ce(ce_log log);
    while (!log.stop) begin
      @(posedge tb_top.clk);
      if (tb_top.phy_phase_start[log.ch] && tb_top.phy_phase[log.ch] == 0 && tb_top.phy_cyc_type[log.ch] != CYC_IDLE
          && !tb_top.phy_ce_n[log.ch][log.ce]) begin
        ce_cycle_t c;
        c.at = model_now(log.ch);
        c.last = c.at;
        c.kind = tb_top.phy_cyc_type[log.ch];
        c.value = tb_top.phy_dq_out[log.ch][7:0];
        if (c.kind == CYC_DOUT && log.cycles.size() != 0 && log.cycles[$].kind == CYC_DOUT) begin
          log.cycles[$].last = c.at;
          continue;
        end
        log.cycles.push_back(c);
      end
    end
  endtask

  // index of the n-th command cycle of the given value, counted from 1
  static function int nth_command(ce_log log, bit [7:0] value, int unsigned n);
    int unsigned seen = 0;
    foreach (log.cycles[i]) begin
      if (log.cycles[i].kind == CYC_CMD && log.cycles[i].value == value) begin
        seen++;
        if (seen == n) return i;
      end
    end
    return -1;
  endfunction

  // last data-out run of a retry step, before the next step's D5h or an FFh
  static function int step_data_out(ce_log log, int unsigned step);
    int from = nth_command(log, 8'hD5, step);
    int found = -1;
    if (from < 0) return -1;
    for (int i = from + 1; i < log.cycles.size(); i++) begin
      if (log.cycles[i].kind == CYC_CMD && log.cycles[i].value inside {8'hD5, 8'hFF}) break;
      if (log.cycles[i].kind == CYC_DOUT) found = i;
    end
    return found;
  endfunction

  // LUN-scope retry program and a seven-step table in the shadow bank, with the erase timeout given
  static task timeout_retry_bank(int unsigned ch, int unsigned erase_timeout);
    owed_retry_program(ch, TR_RETRY_PC, 1'b0);
    owed_tables(ch, TR_ENTRY0);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * TO_ERASE)), erase_timeout);
    commit_channel(ch);
  endtask

  // one round: lun 1 erases, then a read of lun 0 runs a loop that fails at every step
  static task timeout_retry_round(int unsigned ch, bit hang, ce_log log, output pnf_expect read,
                                     output pnf_expect erase_entry, output longint unsigned confirm_at);
    int unsigned counts[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_READ, ch, TR_CE, 0, TR_BLOCK, 0, 9);
    int event_index;
    slot_counts(counts, 0, 16'h0001, 300);
    inject_retry_errors(desc, counts, 8'hF0, 300, 8);
    start_log(ch, TR_CE);
    log.ch = ch;
    log.ce = TR_CE;
    fork
      watch_ce(log);
    join_none
    if (hang) tb_top.targets[ch][TR_CE].hang_next(1, KIND_ERASE);
    submit(make_desc(OPC_ERASE, ch, TR_CE, 1, hang ? 41 : 40), erase_entry);
    wait_lun_kind(ch, TR_CE, 1, KIND_ERASE);
    submit(desc, read);
    event_index = first_event_after(ch, TR_CE, 0, 8'hD0);
    confirm_at = (event_index >= 0) ? tb_top.targets[ch][TR_CE].events[event_index].at : 0;
  endtask

  // A timeout of the CE mate's erase lands in the read's loop at a point set by the fraction of
  // the gap after step 2 (or in step 3 when the fraction is negative). The erase timeout comes
  // from a first round without a hang.
  static task timeout_retry_channel(int unsigned ch, real fraction);
    string what = $sformatf("ch %0d", ch);
    ce_log calibration = new();
    ce_log log = new();
    pnf_expect read;
    pnf_expect erase_entry;
    pnf_expect after_read;
    pnf_expect after_erase;
    pnf_nand_event_t found[$];
    longint unsigned confirm_at;
    longint unsigned gap_start;
    longint unsigned gap_length;
    longint unsigned deadline;
    longint unsigned reset_at;
    int step_command;
    int dout;
    int reset_event;
    int restore = -1;
    int next_read;
    int unsigned timeout;
    int unsigned epoch;
    bit between;
    string place;
    string step_seen;

    program_page(ch, TR_CE, 0, TR_BLOCK, 0, 9);
    program_page(ch, TR_CE, 0, TR_BLOCK, 1, 9);
    tb_top.phy_times[ch].t_feat = TR_FEATURE_BUSY;
    tb_top.phy_times[ch].t_bers = TR_ERASE_BUSY;
    timeout_retry_bank(ch, 4_000_000);

    // first round, the erase ends on its own after the loop
    timeout_retry_round(ch, 1'b0, calibration, read, erase_entry, confirm_at);
    wait_done(read, 200_000);
    wait_done(erase_entry, 200_000);
    calibration.stop = 1'b1;
    check(read.got_status == ST_UNCORRECTABLE && read.retry_steps == 7,
          $sformatf("%s: the first round's read expected UNCORRECTABLE after 7 steps (reference model %0d)", what,
                    read.retry_steps));
    step_command = nth_command(calibration, 8'hD5, TR_GAP_STEP + 1);
    dout = step_data_out(calibration, TR_GAP_STEP);
    if (step_command < 0 || dout < 0) begin
      fail($sformatf("%s: the first round shows no data-out of step %0d before step %0d", what, TR_GAP_STEP,
                     TR_GAP_STEP + 1));
      return;
    end
    gap_start = calibration.cycles[dout].last - confirm_at;
    gap_length = calibration.cycles[step_command].at - calibration.cycles[dout].last;
    if (fraction >= 0.0) timeout = int'(gap_start + fraction * gap_length) - TR_COUNT_START / 2;
    else timeout = int'(gap_start + gap_length + TR_FEATURE_BUSY / 2);
    note($sformatf("%s: after step %0d the loop waits %0d clocks for the next step, from %0d clocks after the erase's D0h; erase timeout %0d",
                   what, TR_GAP_STEP, gap_length, gap_start, timeout));

    // second round, the erase hangs and times out
    tb_top.phy_times[ch].t_bers = 3000;
    timeout_retry_bank(ch, timeout);
    epoch = channel_epoch[ch];
    timeout_retry_round(ch, 1'b1, log, read, erase_entry, confirm_at);
    only(read, ST_ABORTED_BY_RESET);
    only(erase_entry, ST_TIMEOUT);
    wait_done(read, 200_000);
    wait_done(erase_entry, 200_000);
    clear_errors(read.desc);
    submit(make_desc(OPC_READ, ch, TR_CE, 0, TR_BLOCK, 1, 9), after_read);
    submit(make_desc(OPC_ERASE, ch, TR_CE, 1, 42), after_erase);
    wait_done(after_read, 200_000);
    wait_done(after_erase, 200_000);
    log.stop = 1'b1;

    // where the timeout fell
    dout = step_data_out(log, TR_GAP_STEP);
    reset_event = first_event_after(ch, TR_CE, 0, 8'hFF);
    check(count_events(ch, TR_CE, 8'hFF) == 1,
          $sformatf("%s: %0d FFh after the timeout, expected 1", what, count_events(ch, TR_CE, 8'hFF)));
    if (dout < 0 || reset_event < 0) begin
      fail($sformatf("%s: no data-out of step %0d (%0d) or no FFh (%0d) in the second round", what, TR_GAP_STEP, dout,
                     reset_event));
      return;
    end
    reset_at = tb_top.targets[ch][TR_CE].events[reset_event].at;
    deadline = confirm_at + timeout;
    between = fraction >= 0.0 && deadline >= log.cycles[dout].last + TR_MARGIN
              && deadline + TR_COUNT_START + TR_MARGIN <= log.cycles[dout].last + gap_length;
    place = between ? "between steps" : "not between steps";
    note($sformatf("%s: erase D0h at %0d, step %0d data-out ends at %0d, timeout from %0d to %0d, FFh at %0d, %s", what,
                   confirm_at, TR_GAP_STEP, log.cycles[dout].last, deadline, deadline + TR_COUNT_START, reset_at,
                   place));

    // A timeout between two steps is held until the next step is in the sequencer, so the FFh
    // cannot come before the step was due. The reset can stop that step before its first bus
    // cycle, so the step's D5h need not appear, but the step must not reach its array read.
    if (between) begin
      longint unsigned step_due = log.cycles[dout].last + gap_length;
      int array_read = first_event_after(ch, TR_CE, log.cycles[dout].last, 8'h30);
      timeout_retry_between++;
      hit("timeout_between_retry_steps");
      step_command = nth_command(log, 8'hD5, TR_GAP_STEP + 1);
      step_seen = "was not sent";
      if (step_command >= 0 && log.cycles[step_command].at < reset_at) begin
        step_seen = $sformatf("came at %0d", log.cycles[step_command].at);
      end
      note($sformatf("%s: step %0d was due at %0d, its D5h %s", what, TR_GAP_STEP + 1, step_due, step_seen));
      check(reset_at + TR_MARGIN >= step_due,
            $sformatf("%s: FFh at %0d, %0d clocks before step %0d was due, while the read waited between two steps",
                      what, reset_at, step_due - reset_at, TR_GAP_STEP + 1));
      if (array_read >= 0) begin
        check(tb_top.targets[ch][TR_CE].events[array_read].at > reset_at,
              $sformatf("%s: step %0d reached its array read at %0d before the FFh at %0d", what, TR_GAP_STEP + 1,
                        tb_top.targets[ch][TR_CE].events[array_read].at, reset_at));
      end
    end else if (fraction < 0.0) begin
      hit("timeout_in_retry_step");
    end

    // entry 0 of the read's epoch before the lun takes new work
    offset_writes(ch, TR_CE, found);
    foreach (found[i]) if (found[i].at > reset_at && restore < 0) restore = i;
    next_read = first_event_after(ch, TR_CE, reset_at, 8'h30);
    check(restore >= 0 && found[restore].cmd == 8'hD5 && found[restore].lun == 0 &&
          found[restore].value[7:0] == ref_model.retry_offset[ch][epoch % 2][2 * TR_CE][0] &&
          found[restore].epoch == epoch,
          $sformatf("%s: no D5h of retry entry 0 to lun 0 in epoch %0d after the FFh", what, epoch));
    check(restore >= 0 && next_read >= 0 && found[restore].at < tb_top.targets[ch][TR_CE].events[next_read].at,
          $sformatf("%s: lun 0 read the array after the FFh before retry entry 0 was written", what));
  endtask

  static task test_timeout_retry();
    timeout_retry_between = 0;
    hold_reset();
    set_nand_times(600, 2000, 3000);
    bring_up();
    read_epochs();
    fork
      timeout_retry_channel(0, 0.5);
      timeout_retry_channel(1, 0.3);
      timeout_retry_channel(2, 0.7);
      timeout_retry_channel(3, -1.0);
    join
    check(timeout_retry_between != 0, "no round placed the busy timeout between two retry steps");
    wait_quiet(100_000);
    check_error_counts();
    check_ring_idle();
  endtask

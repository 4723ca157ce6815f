  localparam int unsigned FAILED_ERASE_TIMEOUT = 30_000;
  localparam int unsigned FAILED_RESET_TIMEOUT = 30_000;

  // The specification gives no figure for how soon the mark follows the reset's timeout, so the
  // test waits this long past the deadline before it calls the mark missing.
  localparam int unsigned FAILED_MARK_SLACK = 20_000;

  static bit neighbour_stop [NUM_CH];
  static pnf_expect neighbour_entries [NUM_CH][$];

  // programs with read-back on another lun until the case on channel owner stops them
  static task neighbour(int unsigned owner, int unsigned ch, int unsigned ce, int unsigned lun);
    int unsigned page = 0;
    while (!neighbour_stop[owner]) begin
      pnf_expect program_entry;
      pnf_expect read_entry;
      submit(make_desc(OPC_PROGRAM, ch, ce, lun, 60, page, 9), program_entry);
      submit(make_desc(OPC_READ, ch, ce, lun, 60, page, 9), read_entry);
      neighbour_entries[owner].push_back(program_entry);
      neighbour_entries[owner].push_back(read_entry);
      wait_done(program_entry, 200_000);
      wait_done(read_entry, 200_000);
      page++;
    end
  endtask

  static function int unsigned neighbour_done(int unsigned owner, int unsigned ch, int unsigned ce,
                                                 longint unsigned from, longint unsigned to);
    int unsigned count = 0;
    foreach (neighbour_entries[owner][i]) begin
      pnf_expect e = neighbour_entries[owner][i];
      if (e.desc.ch == ch && e.desc.ce == ce && e.completed && e.completed_cycle > from && e.completed_cycle < to) count++;
    end
    return count;
  endfunction

  // array commands that reached one lun after a point in model time
  static function int unsigned array_commands_after(int unsigned ch, int unsigned ce, int unsigned lun,
                                                       longint unsigned after);
    int unsigned count = 0;
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t record = tb_top.targets[ch][ce].events[i];
      if (record.at > after && record.lun == int'(lun) && record.cmd inside {8'h30, 8'h32, 8'h10, 8'h11, 8'hD0, 8'hD1}) begin
        count++;
      end
    end
    return count;
  endfunction

  static function logic [31:0] lun_status_value(int unsigned ch, int unsigned ce, int unsigned lun, bit failed);
    return {15'd0, failed, 16'(ref_model.error_count[pnf_ref_model::lun_index(make_desc(OPC_READ, ch, ce, lun))])};
  endfunction

  // An erase hangs, and so does the die reset that follows its timeout. The lun is then marked
  // failed until software clears the mark, while two other luns keep running.
  static task failed_lun_case(int unsigned ch, int unsigned ce, int unsigned lun);
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    string what = $sformatf("ch %0d ce %0d lun %0d", ch, ce, lun);
    longint unsigned index = pnf_ref_model::lun_index(make_desc(OPC_READ, ch, ce, lun));
    int unsigned mate = 1 - lun;
    pnf_expect stuck;
    pnf_expect e;
    pnf_expect queued[$];
    pnf_expect later[$];
    logic [31:0] status;
    longint unsigned hang_cycle;
    longint unsigned marked_cycle;
    longint unsigned confirm_at = 0;
    longint unsigned reset_at = 0;
    longint unsigned marked_at;
    int reset = -1;

    profile.timeout[TO_ERASE] = 24'(FAILED_ERASE_TIMEOUT);
    profile.timeout[TO_RESET] = 24'(FAILED_RESET_TIMEOUT);
    commit_profile(ch, profile);
    program_page(ch, ce, lun, 30, 0, 9);
    reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), 32'h0, '1, $sformatf("LUN_STATUS of %s before the hang", what));

    // erase and its automatic reset both hang
    tb_top.targets[ch][ce].hang_next(lun, KIND_ERASE);
    tb_top.targets[ch][ce].hang_next(lun, KIND_RESET);
    start_log(ch, ce);
    submit(make_desc(OPC_ERASE, ch, ce, lun, 31), stuck);
    only(stuck, ST_TIMEOUT);
    wait_lun_kind(ch, ce, lun, KIND_ERASE);
    hang_cycle = tb_top.cycle;
    fork
      neighbour(ch, ch, (ce + 1) % NUM_CE, lun);
      neighbour(ch, (ch + 1) % NUM_CH, ce, lun);
    join_none

    // queued behind the erase, on its block and on others
    submit(make_desc(OPC_READ, ch, ce, lun, 30, 0, 9), e);
    queued.push_back(e);
    submit(make_desc(OPC_PROGRAM, ch, ce, lun, 32, 0, 9), e);
    queued.push_back(e);
    submit(make_desc(OPC_READ, ch, ce, lun, 31, 0, 9), e);
    queued.push_back(e);
    submit(make_desc(OPC_ERASE, ch, ce, lun, 31), e);
    queued.push_back(e);
    foreach (queued[i]) only(queued[i], ST_LUN_FAILED);

    // the automatic reset
    while (count_events(ch, ce, 8'hFF) == 0 && tb_top.cycle - hang_cycle < 2 * FAILED_ERASE_TIMEOUT) clocks(16);
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t record = tb_top.targets[ch][ce].events[i];
      if (record.cmd == 8'hD0 && record.lun == int'(lun) && confirm_at == 0) confirm_at = record.at;
      if (record.cmd == 8'hFF && reset < 0) begin
        reset = i;
        reset_at = record.at;
      end
    end
    if (reset < 0 || confirm_at == 0) begin
      fail($sformatf("%s: no D0h (%0d) or no FFh after the erase hung", what, confirm_at));
      give_up();
    end
    note($sformatf("%s: D0h at %0d, FFh at %0d (%0d later)", what, confirm_at, reset_at, reset_at - confirm_at));
    check(reset_at >= confirm_at + FAILED_ERASE_TIMEOUT,
          $sformatf("%s: FFh %0d clocks after D0h, before the erase timeout of %0d", what, reset_at - confirm_at,
                    FAILED_ERASE_TIMEOUT));

    // no mark while the reset's own time runs
    while (model_now(ch) < reset_at + FAILED_RESET_TIMEOUT / 2) clocks(16);
    reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), 32'h0, 32'h1 << LUN_STATUS_FAILED,
               $sformatf("LUN_STATUS.FAILED of %s while its reset runs", what));
    foreach (queued[i]) begin
      check(!queued[i].completed, $sformatf("%s: queued cid %0d completed %s before the reset timed out", what,
                                            queued[i].desc.cid, status_name(queued[i].got_status)));
    end

    // the mark
    do begin
      reg_read(lun_reg(ch, ce, lun, LUN_STATUS), status);
      if (status[LUN_STATUS_FAILED]) break;
      clocks(64);
    end while (model_now(ch) < reset_at + FAILED_RESET_TIMEOUT + FAILED_MARK_SLACK);
    marked_at = model_now(ch);
    marked_cycle = tb_top.cycle;
    if (!status[LUN_STATUS_FAILED]) begin
      fail($sformatf("%s: LUN_STATUS reads %08h, FAILED still clear %0d clocks after the FFh", what, status,
                     marked_at - reset_at));
      give_up();
    end
    note($sformatf("%s: FAILED read as set at %0d, %0d clocks after the FFh", what, marked_at, marked_at - reset_at));
    check(marked_at >= reset_at + FAILED_RESET_TIMEOUT,
          $sformatf("%s: FAILED set %0d clocks after the FFh, before the reset timeout of %0d", what,
                    marked_at - reset_at, FAILED_RESET_TIMEOUT));
    ref_model.lun_failed[index] = 1'b1;

    // the other luns ran while this one hung
    neighbour_stop[ch] = 1'b1;
    check(neighbour_done(ch, ch, (ce + 1) % NUM_CE, hang_cycle, marked_cycle) >= 2,
          $sformatf("%s: ch %0d ce %0d completed %0d commands while the lun hung", what, ch, (ce + 1) % NUM_CE,
                    neighbour_done(ch, ch, (ce + 1) % NUM_CE, hang_cycle, marked_cycle)));
    check(neighbour_done(ch, (ch + 1) % NUM_CH, ce, hang_cycle, marked_cycle) >= 2,
          $sformatf("%s: ch %0d ce %0d completed %0d commands while the lun hung", what, (ch + 1) % NUM_CH, ce,
                    neighbour_done(ch, (ch + 1) % NUM_CH, ce, hang_cycle, marked_cycle)));

    // the timed-out erase and everything queued behind it
    wait_done(stuck, 100_000);
    foreach (queued[i]) wait_done(queued[i], 100_000);
    reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), lun_status_value(ch, ce, lun, 1'b1), '1,
               $sformatf("LUN_STATUS of %s after the failed reset", what));
    reg_expect(lun_reg(ch, ce, mate, LUN_STATUS), 32'h0, 32'h1 << LUN_STATUS_FAILED,
               $sformatf("LUN_STATUS.FAILED of the CE mate of %s", what));

    // later commands
    submit(make_desc(OPC_READ, ch, ce, lun, 30, 0, 9), e);
    later.push_back(e);
    submit(make_desc(OPC_PROGRAM, ch, ce, lun, 33, 0, 9), e);
    later.push_back(e);
    submit(make_desc(OPC_ERASE, ch, ce, lun, 34), e);
    later.push_back(e);
    foreach (later[i]) begin
      check(later[i].status_mask == (16'h1 << ST_LUN_FAILED),
            $sformatf("%s: the reference model expects %s for a command to the failed lun", what,
                      later[i].allowed_text()));
      wait_done(later[i], 100_000);
    end
    check(array_commands_after(ch, ce, lun, reset_at) == 0,
          $sformatf("%s: %0d array commands reached the failed lun", what, array_commands_after(ch, ce, lun, reset_at)));
    check(!tb_top.targets[ch][ce].page_written(lun, row_of(lun, 32, 0)) &&
          !tb_top.targets[ch][ce].page_written(lun, row_of(lun, 33, 0)),
          $sformatf("%s: a program refused with LUN_FAILED reached the array", what));
    reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), lun_status_value(ch, ce, lun, 1'b1), '1,
               $sformatf("LUN_STATUS of %s after the refused commands", what));

    // the clear
    reg_expect(lun_reg(ch, ce, lun, LUN_CLEAR), 32'h0, '1, $sformatf("LUN_CLEAR of %s", what));
    reg_write(lun_reg(ch, ce, lun, LUN_CLEAR), 32'h0);
    reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), lun_status_value(ch, ce, lun, 1'b1), '1,
               $sformatf("LUN_STATUS of %s after a write of 0 to LUN_CLEAR", what));
    reg_write(lun_reg(ch, ce, lun, LUN_CLEAR), 32'h1);
    ref_model.lun_failed[index] = 1'b0;
    reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), lun_status_value(ch, ce, lun, 1'b0), '1,
               $sformatf("LUN_STATUS of %s after LUN_CLEAR", what));

    // The nand model keeps the lun busy until it sees FFh, so software resets the die before new work.
    submit(make_desc(OPC_RESET_LUN, ch, ce, lun), e);
    wait_done(e, 100_000);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: RESET_LUN after the clear gave %s", what, status_name(e.got_status)));
    check(count_events(ch, ce, 8'hFF) == 2, $sformatf("%s: %0d FFh in all, expected the automatic one and RESET_LUN", what,
                                                      count_events(ch, ce, 8'hFF)));
    submit(make_desc(OPC_READ, ch, ce, lun, 30, 0, 9), e);
    wait_done(e, 100_000);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: read after the clear gave %s", what, status_name(e.got_status)));
    submit(make_desc(OPC_ERASE, ch, ce, lun, 31), e);
    wait_done(e, 100_000);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: erase after the clear gave %s", what, status_name(e.got_status)));
    program_page(ch, ce, lun, 31, 0, 9);
    submit(make_desc(OPC_READ, ch, ce, lun, 31, 0, 9), e);
    wait_done(e, 100_000);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: read of the page programmed after the clear gave %s", what,
                                                status_name(e.got_status)));
    check(array_commands_after(ch, ce, lun, reset_at) == 4,
          $sformatf("%s: %0d array commands reached the lun after the clear, expected 4", what,
                    array_commands_after(ch, ce, lun, reset_at)));
    hit("lun_failed");
  endtask

  static task test_lun_failed();
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    fork
      failed_lun_case(2, 3, 0);
      failed_lun_case(6, 1, 1);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

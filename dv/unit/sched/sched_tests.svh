  localparam int ST_ABORTED_CODE = 7;
  localparam int ST_LUN_FAILED_CODE = 9;
  localparam int ST_HOST_ERROR_CODE = 11;

  task automatic release_lun(input int l);
    hold_lun[l] = 1'b0;
  endtask

  task automatic wait_dispatch(input int tag, input int limit = 2000);
    int n;
    n = 0;
    while (cmds[tag].dispatch_cycle < 0 && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) fail($sformatf("tag %0d never dispatched", tag));
  endtask

  // same-block commands back to back keep their order
  task automatic test_dr1_back_to_back();
    enqueue(1, CLS_ERASE, 0, 0, 0, 5);
    enqueue(2, CLS_READ, 0, 0, 0, 5);
    enqueue(3, CLS_PROGRAM, 0, 0, 0, 5);
    enqueue(4, CLS_READ, 0, 0, 0, 5);
    wait_idle();
    check(cmds[2].dispatch_cycle > cmds[1].final_cycle, "read passed the erase of its block");
    check(cmds[3].dispatch_cycle > cmds[2].final_cycle, "program passed the read of its block");
    check(cmds[4].dispatch_cycle > cmds[3].final_cycle, "read passed the program of its block");
  endtask

  // Intake is closed while a retire is in the retire register, so the earliest enqueue behind a
  // retiring tail comes in the clock after its write; it links to nothing and becomes a head.
  int same_clock_hits;
  bit retired_last;
  int retired_tag_last;

  always @(posedge clk) begin
    if (rst_n && dut.enq_valid && dut.retire_valid) begin
      fail($sformatf("enqueue of tag %0d while tag %0d retires", fe_sched_entry.tag, dut.retire_tag));
    end
    if (rst_n && dut.enq_valid && retired_last && cmds[retired_tag_last].block == 7
        && fe_sched_entry.block == 16'd7) begin
      same_clock_hits++;
    end
    retired_last = rst_n && dut.retire_valid;
    retired_tag_last = int'(dut.retire_tag);
  end

  task automatic test_dr1_retire_same_clock();
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 3);
    wait_dispatch(1);
    for (int d = 0; d < 5; d++) begin
      int a;
      int b;
      a = 10 + 2 * d;
      b = 11 + 2 * d;
      enqueue(a, CLS_READ, 0, 0, 0, 7);
      wait_cycles(3);
      cfg_ch_abort[0] <= 1'b1;
      @(posedge clk);
      cfg_ch_abort[0] <= 1'b0;
      wait_cycles(d);
      enqueue(b, CLS_READ, 0, 0, 0, 7);
      wait_cycles(20);
      check(cmds[a].cmpl_status == ST_ABORTED_CODE, $sformatf("tag %0d not aborted", a));
      check(dut.entry_valid[b] && dut.entry_head[b], $sformatf("tag %0d lost behind a retired tail", b));
    end
    release_lun(0);
    wait_idle();
    check(same_clock_hits > 0, "no enqueue came in the clock after the retire of its tail");
    check(cmds[19].dispatch_cycle > 0, "last read never ran");
  endtask

  // a read passes a queued program to another block
  task automatic test_read_bypass();
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    enqueue(2, CLS_PROGRAM, 0, 0, 0, 2);
    enqueue(3, CLS_READ, 0, 0, 0, 3);
    wait_cycles(50);
    release_lun(0);
    wait_idle();
    check(cmds[3].dispatch_cycle < cmds[2].dispatch_cycle, "read did not pass the program");
  endtask

  // but never one to its own block
  task automatic test_no_bypass_same_block();
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    enqueue(2, CLS_PROGRAM, 0, 0, 0, 2);
    enqueue(3, CLS_READ, 0, 0, 0, 2);
    wait_cycles(50);
    release_lun(0);
    wait_idle();
    check(cmds[3].dispatch_cycle > cmds[2].final_cycle, "read passed the program of its block");
  endtask

  // after bypass_limit reads in a row the waiting program goes
  task automatic test_bypass_limit();
    cfg_lun_limits[0].bypass_limit = 4'd2;
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    enqueue(2, CLS_PROGRAM, 0, 0, 0, 9);
    enqueue(3, CLS_READ, 0, 0, 0, 11);
    enqueue(4, CLS_READ, 0, 0, 0, 12);
    enqueue(5, CLS_READ, 0, 0, 0, 13);
    enqueue(6, CLS_READ, 0, 0, 0, 14);
    wait_cycles(20);
    release_lun(0);
    wait_idle();
    check(cmds[3].dispatch_cycle < cmds[2].dispatch_cycle, "program went before the first read");
    check(cmds[2].dispatch_cycle < cmds[5].dispatch_cycle, "more reads than the limit passed the program");
    check(cmds[5].dispatch_cycle < cmds[6].dispatch_cycle, "last reads out of order");
  endtask

  // read ID waits for the CE mate and holds it
  task automatic test_target_scope_hold();
    hold_lun[1] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 1, 4);
    wait_dispatch(1);
    enqueue(2, CLS_READ_ID, 0, 0, 0, 0);
    wait_cycles(100);
    check(cmds[2].dispatch_cycle < 0, "read ID went while the mate was busy");
    hold_lun[0] = 1'b1;
    release_lun(1);
    wait_dispatch(2);
    enqueue(3, CLS_READ, 0, 0, 1, 6);
    wait_cycles(60);
    check(cmds[3].dispatch_cycle < 0, "mate read went during read ID");
    release_lun(0);
    wait_idle();
    check(cmds[3].dispatch_cycle > cmds[2].final_cycle, "mate read overlapped read ID");
  endtask

  // die reset goes at once, stops both LUNs, and the queue goes on
  task automatic test_die_reset_at_once();
    int start;
    hold_lun[0] = 1'b1;
    hold_lun[1] = 1'b1;
    enqueue(1, CLS_PROGRAM, 0, 0, 0, 3);
    enqueue(2, CLS_PROGRAM, 0, 0, 1, 8);
    wait_dispatch(1);
    wait_dispatch(2);
    enqueue(3, CLS_READ, 0, 0, 0, 3);
    enqueue(4, CLS_READ, 0, 0, 0, 3);
    start = cycle;
    enqueue(5, CLS_RESET, 0, 0, 0, 0);
    wait_dispatch(5);
    check(cmds[5].dispatch_cycle - start < 12, "die reset waited");
    release_lun(0);
    release_lun(1);
    wait_idle();
    check(cmds[1].final_cycle <= cmds[5].final_cycle, "program not stopped by the reset");
    check(cmds[3].dispatch_cycle > cmds[5].final_cycle, "queued read ran during the reset");
    check(cmds[4].dispatch_cycle > cmds[3].final_cycle, "queued reads out of order");
  endtask

  // entries marked behind a running op keep their tags until they are heads
  task automatic test_abort_stale_link();
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 5);
    wait_dispatch(1);
    enqueue(2, CLS_READ, 0, 0, 0, 5);
    enqueue(3, CLS_READ, 0, 0, 0, 5);
    enqueue(4, CLS_READ, 0, 0, 1, 6);
    hold_lun[1] = 1'b1;
    wait_dispatch(4);
    enqueue(5, CLS_PROGRAM, 0, 0, 1, 7);
    cfg_ch_abort[0] <= 1'b1;
    @(posedge clk);
    cfg_ch_abort[0] <= 1'b0;
    wait_cycles(60);
    check(sched_cfg_sweep_busy[0], "sweep not busy while marked entries wait");
    check(cmds[2].cmpl_cycle < 0 && cmds[3].cmpl_cycle < 0, "marked entry freed behind a running op");
    release_lun(0);
    release_lun(1);
    wait_idle();
    check(cmds[2].cmpl_status == ST_ABORTED_CODE && cmds[3].cmpl_status == ST_ABORTED_CODE,
          "chained entries not aborted");
    check(cmds[2].cmpl_cycle > cmds[1].final_cycle, "aborted before its predecessor ended");
    check(cmds[2].dispatch_cycle < 0 && cmds[3].dispatch_cycle < 0, "marked entry dispatched");
    check(cmds[5].cmpl_status == ST_ABORTED_CODE, "staged program not aborted");
    check(!sched_cfg_sweep_busy[0], "sweep still busy");
    enqueue(2, CLS_READ, 0, 0, 0, 5);
    enqueue(5, CLS_PROGRAM, 0, 0, 1, 7);
    wait_idle();
    check(cmds[2].dispatch_cycle > 0 && cmds[5].dispatch_cycle > 0, "reused tags did not run");
  endtask

  // epoch is latched when the op is decided, and counts on its bank until final
  task automatic test_epoch_latched();
    cfg_ch_epoch[0] <= 8'd3;
    seq_ready_force[0] = 1'b0;
    enqueue(1, CLS_READ, 0, 0, 0, 2);
    while (!sched_seq_valid[0]) @(posedge clk);
    check(sched_seq_op[0].epoch == 8'd3, "op epoch is not the channel epoch");
    cfg_ch_epoch[0] <= 8'd4;
    wait_cycles(5);
    check(sched_seq_op[0].epoch == 8'd3, "op epoch followed a later commit");
    check(sched_cfg_bank_busy[0][1] && !sched_cfg_bank_busy[0][0], "bank busy does not follow the op");
    rrm_manual = 1'b1;
    seq_ready_force[0] = 1'b1;
    wait_cycles(60);
    check(sched_cfg_bank_busy[0][1], "bank released before the read was final");
    final_q.push_back('{due: cycle, final_rec: '{ch: 3'd0, buf_id: cmds[1].buf_id[0], tag: 8'd1,
                                                 retry_steps: '0, fail_map: '0, soft_done: 1'b0}});
    rrm_manual = 1'b0;
    enqueue(2, CLS_ERASE, 0, 0, 1, 2);
    wait_idle();
    check(cmds[1].epoch == 3 && cmds[2].epoch == 4, "epochs not taken at dispatch");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy");
  endtask

  // timeout gives an automatic die reset; its own timeout fails the LUN
  task automatic test_timeout_reset_failed();
    int reset_seen;
    timeout_lun[0] = 1'b1;
    reset_timeout_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 2);
    reset_seen = 0;
    for (int n = 0; n < 400 && reset_seen == 0; n++) begin
      @(posedge clk);
      if (sched_seq_valid[0] && seq_sched_ready[0] && sched_seq_op[0].entry == EP_LUN_RESET
          && sched_seq_op[0].tag == 8'd1) begin
        reset_seen = 1;
      end
    end
    check(reset_seen == 1, "no automatic die reset with the timed-out tag");
    wait_cycles(100);
    check(sched_cfg_lun_failed[0], "LUN not failed after its reset timed out");
    enqueue(2, CLS_READ, 0, 0, 0, 3);
    wait_idle();
    check(cmds[2].cmpl_status == ST_LUN_FAILED_CODE, "command to a failed LUN not refused");
    cfg_lun_clear_failed[0] <= 1'b1;
    @(posedge clk);
    cfg_lun_clear_failed[0] <= 1'b0;
    enqueue(3, CLS_READ, 0, 0, 0, 3);
    wait_idle();
    check(cmds[3].dispatch_cycle > 0, "LUN still failed after clear");
  endtask

  // model counterexample: a read op must not reach the sequencer before its assign
  task automatic test_op_waits_assign();
    assign_ready_force = 1'b0;
    enqueue(1, CLS_READ, 0, 0, 0, 2);
    for (int n = 0; n < 40; n++) begin
      @(posedge clk);
      if (sched_seq_valid[0]) fail("read op shown before its assign was taken");
    end
    assign_ready_force = 1'b1;
    wait_idle();
    check(cmds[1].dispatch_cycle > 0, "read never dispatched");
  endtask

  // model counterexample: rrm's final can overtake the read's last sequencer event
  task automatic test_final_before_dout();
    rrm_manual = 1'b1;
    evt_stall[0] = 1'b1;
    enqueue(1, CLS_READ, 0, 0, 0, 2);
    enqueue(2, CLS_READ, 0, 0, 0, 3);
    wait_dispatch(1);
    while (ctx[0].busy) @(posedge clk);
    final_q.push_back('{due: cycle, final_rec: '{ch: 3'd0, buf_id: cmds[1].buf_id[0], tag: 8'd1,
                                                 retry_steps: '0, fail_map: '0, soft_done: 1'b0}});
    wait_cycles(30);
    check(cmds[2].dispatch_cycle < 0, "LUN released before the read's last event");
    evt_stall[0] = 1'b0;
    wait_cycles(5);
    rrm_manual = 1'b0;
    wait_idle();
    check(cmds[2].dispatch_cycle > 0, "LUN never released");
  endtask

  // model counterexample: a failed CE mate does not block a target-scope op
  task automatic test_scope_failed_mate();
    reset_timeout_lun[1] = 1'b1;
    enqueue(1, CLS_RESET, 0, 0, 1, 0);
    wait_idle();
    check(sched_cfg_lun_failed[1], "mate not failed");
    enqueue(2, CLS_READ_ID, 0, 0, 0, 0);
    wait_idle();
    check(cmds[2].dispatch_cycle > 0, "read ID blocked by a failed mate");
  endtask

  // model counterexample: a staged program on a LUN that fails is refused and frees its buffer
  task automatic test_staged_failed_lun();
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_READ, 0, 0, 0, 2);
    wait_dispatch(1);
    enqueue(2, CLS_PROGRAM, 0, 0, 0, 4);
    wait_cycles(40);
    timeout_lun[0] = 1'b1;
    reset_timeout_lun[0] = 1'b1;
    release_lun(0);
    wait_idle();
    check(cmds[2].cmpl_status == ST_LUN_FAILED_CODE, "staged program on a failed LUN not refused");
    enqueue(3, CLS_READ, 0, 1, 0, 2);
    enqueue(4, CLS_READ, 0, 2, 0, 2);
    wait_idle();
    check(cmds[3].dispatch_cycle > 0 && cmds[4].dispatch_cycle > 0, "buffers not returned");
  endtask

  // staging that saw a host error completes the program without running it
  task automatic test_host_error();
    host_error_tag[1] = 1'b1;
    enqueue(1, CLS_PROGRAM, 0, 0, 0, 4);
    enqueue(2, CLS_READ, 0, 0, 0, 4);
    wait_idle();
    host_error_tag[1] = 1'b0;
    check(cmds[1].cmpl_status == ST_HOST_ERROR_CODE && cmds[1].dispatch_cycle < 0, "host error not reported");
    check(cmds[2].dispatch_cycle > 0, "successor stuck behind the failed program");
  endtask


  // suspension helpers
  task automatic enable_suspend(input int ch);
    for (int b = 0; b < 2; b++) begin
      cfg_ch_entries[ch][b][EP_SUSPEND] = '{valid: 1'b1, target_scope: 1'b0, pc: 6'd60};
      cfg_ch_entries[ch][b][EP_RESUME] = '{valid: 1'b1, target_scope: 1'b0, pc: 6'd62};
    end
  endtask

  task automatic enable_retry(input int ch, input bit target);
    for (int b = 0; b < 2; b++) begin
      cfg_ch_entries[ch][b][EP_RETRY_READ] = '{valid: 1'b1, target_scope: target, pc: 6'd50};
      cfg_ch_entries[ch][b][EP_RETRY_RESTORE] = '{valid: 1'b1, target_scope: target, pc: 6'd56};
    end
  endtask

  function automatic int count_ops(input pnf_entry_e e, input int tag = -1);
    int n;
    n = 0;
    foreach (op_log[i]) begin
      if (op_log[i].entry == e && (tag < 0 || op_log[i].tag == tag)) n++;
    end
    return n;
  endfunction

  function automatic int first_op(input pnf_entry_e e, input int tag = -1, input int lun = -1, input int after = -1);
    foreach (op_log[i]) begin
      if (op_log[i].entry == e && (tag < 0 || op_log[i].tag == tag) && (lun < 0 || op_log[i].lun == lun)
          && op_log[i].cycle > after) begin
        return op_log[i].cycle;
      end
    end
    return -1;
  endfunction

  int retire_count[NUM_TAGS];

  int erase_status_seen;
  int erase_fail_seen;
  int read_install_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && seq_sched_evt_valid[0] && sched_seq_evt_ready[0] && seq_sched_evt[0].entry == EP_ERASE
        && seq_sched_evt[0].kind == EVT_DONE) begin
      erase_status_seen++;
      if (seq_sched_evt[0].status == ST_ERASE_FAIL) erase_fail_seen++;
    end
    if (rst_n && ctx[0].busy && ctx[0].entry == EP_READ && read_install_cycle < 0) begin
      read_install_cycle = cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.retire_valid) retire_count[dut.retire_tag]++;
  end

  // continuous reads to a LUN mid-erase: limit 3, two reads per suspension, then the erase ends
  task automatic test_dr5_suspend_cap();
    enable_suspend(0);
    cfg_lun_limits[0] = '{suspend_limit: 3'd3, reads_per_suspend: 3'd2, bypass_limit: 4'd15};
    erase_latency = 3000;
    op_latency = 30;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    wait_cycles(40);
    for (int r = 0; r < 10; r++) begin
      enqueue(10 + r, CLS_READ, 0, 0, 0, 20 + r);
      wait_cycles(25);
    end
    wait_idle();
    check(suspend_total == 3, $sformatf("%0d suspensions, limit is 3", suspend_total));
    check(resume_total == 3, $sformatf("%0d resumes for 3 suspensions", resume_total));
    check(served_max == 2, $sformatf("a suspension served %0d reads, cap is 2", served_max));
    check(cmds[1].final_seen && retire_count[1] == 1, "erase not completed exactly once");
    for (int r = 6; r < 10; r++) begin
      check(cmds[10 + r].dispatch_cycle > cmds[1].final_cycle, $sformatf("read %0d ran past the suspend limit", r));
    end
    for (int r = 0; r < 10; r++) begin
      check(cmds[10 + r].final_seen, $sformatf("read %0d not final", r));
    end
  endtask

  // a read hitting the suspend limit on its third erase suspension waits for the erase
  task automatic test_suspend_limit_third();
    enable_suspend(0);
    cfg_lun_limits[0] = '{suspend_limit: 3'd3, reads_per_suspend: 3'd1, bypass_limit: 4'd15};
    erase_latency = 2000;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    wait_cycles(40);
    for (int r = 0; r < 4; r++) begin
      enqueue(10 + r, CLS_READ, 0, 0, 0, 20 + r);
      wait_cycles(r < 3 ? 150 : 1);
    end
    wait_idle();
    check(suspend_total == 3 && resume_total == 3, $sformatf("%0d suspends, %0d resumes", suspend_total, resume_total));
    check(served_max == 1, "more than one read in a suspension");
    check(first_op(EP_SUSPEND, 1, 0, cmds[11].final_cycle) > 0
          && first_op(EP_SUSPEND, 1, 0, cmds[11].final_cycle) < cmds[12].dispatch_cycle,
          "third read not served in the third suspension");
    check(cmds[13].dispatch_cycle > cmds[1].final_cycle, "fourth read passed the suspend limit");
    check(retire_count[1] == 1, "erase retired more than once");
  endtask

  // the suspend finds the erase already finished with FAIL: no park, no resume, one completion
  task automatic test_dr6_suspend_finds_done();
    int read_start;
    enable_suspend(0);
    erase_latency = 400;
    finds_done_lun[0] = 1'b1;
    fail_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    wait_cycles(40);
    enqueue(2, CLS_READ, 0, 0, 0, 7);
    wait_idle();
    read_start = cmds[2].dispatch_cycle;
    check(suspend_total == 1, "no suspend issued");
    check(resume_total == 0, "resume issued for a finished erase");
    check(retire_count[1] == 1, $sformatf("erase retired %0d times", retire_count[1]));
    check(erase_status_seen == 1 && erase_fail_seen == 1, "erase did not end once with ERASE_FAIL");
    check(cmds[2].final_seen && read_start > first_op(EP_SUSPEND, 1), "read did not follow the suspend");
    check(read_install_cycle >= erase_done_cycle && erase_done_cycle > 0, "read entered the array before the erase status");
    enqueue(3, CLS_PROGRAM, 0, 0, 0, 1);
    wait_idle();
    check(cmds[3].dispatch_cycle > 0, "LUN not free after the suspension");
  endtask


  // die reset while an erase is parked: both ops end, nothing resumes, the queue goes on
  task automatic test_reset_while_parked();
    enable_suspend(0);
    erase_latency = 2000;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    wait_cycles(40);
    hold_lun[0] = 1'b1;
    enqueue(2, CLS_READ, 0, 0, 0, 5);
    while (!park[0].busy) @(posedge clk);
    wait_cycles(20);
    enqueue(3, CLS_RESET, 0, 0, 0, 0);
    enqueue(4, CLS_READ, 0, 0, 0, 6);
    wait_dispatch(3);
    hold_lun[0] = 1'b0;
    wait_idle();
    check(resume_total == 0, "parked erase resumed across a die reset");
    check(cmds[1].final_cycle <= cmds[3].final_cycle && retire_count[1] == 1, "parked erase not ended once by the reset");
    check(cmds[2].final_seen && cmds[2].final_cycle <= cmds[3].final_cycle, "read not stopped by the reset");
    check(cmds[4].dispatch_cycle > cmds[3].final_cycle, "queued read ran during the reset");
    enqueue(5, CLS_ERASE, 0, 0, 0, 2);
    enqueue(6, CLS_READ, 0, 0, 0, 8);
    wait_idle();
    check(cmds[5].final_seen && cmds[6].final_seen, "LUN stuck after the reset");
  endtask

  // retry steps, restore with restore = 1 and final, all on the read's epoch
  task automatic test_retry_steps();
    int restore_at;
    enable_retry(0, 1'b0);
    retry_plan[1] = 3;
    cfg_ch_epoch[0] <= 8'd2;
    enqueue(1, CLS_READ, 0, 0, 0, 4);
    wait_dispatch(1);
    cfg_ch_epoch[0] <= 8'd3;
    enqueue(2, CLS_READ, 0, 0, 0, 9);
    wait_idle();
    check(count_ops(EP_RETRY_READ, 1) == 3, $sformatf("%0d retry reads, expected 3", count_ops(EP_RETRY_READ, 1)));
    restore_at = first_op(EP_RETRY_RESTORE, 1);
    check(restore_at > first_op(EP_RETRY_READ, 1, 0, first_op(EP_RETRY_READ, 1, 0, first_op(EP_RETRY_READ, 1))),
          "restore before the last step");
    foreach (op_log[i]) begin
      if (op_log[i].tag == 1) check(op_log[i].epoch == 2, $sformatf("%s on epoch %0d", op_log[i].entry.name(),
                                                                    op_log[i].epoch));
      if (op_log[i].entry == EP_RETRY_READ) begin
        int k;
        k = 0;
        foreach (op_log[j]) if (j <= i && op_log[j].entry == EP_RETRY_READ) k++;
        check(op_log[i].step == k, $sformatf("retry step %0d sent as %0d", k, op_log[i].step));
      end
    end
    check(cmds[2].dispatch_cycle > cmds[1].final_cycle, "LUN released before the read was final");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy");
  endtask

  // a target-scope retry of LUN 0 waits while its CE mate erases
  task automatic test_retry_mate_busy();
    enable_retry(0, 1'b1);
    retry_plan[2] = 2;
    hold_lun[1] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 1, 4);
    wait_dispatch(1);
    enqueue(2, CLS_READ, 0, 0, 0, 3);
    wait_dispatch(2);
    wait_cycles(2000);
    check(!cmds[2].final_seen, "read final before its retry loop");
    check(first_op(EP_RETRY_READ, 2) < 0, "retry step went while the CE mate erased");
    release_lun(1);
    wait_idle();
    check(first_op(EP_RETRY_READ, 2) > cmds[1].final_cycle, "retry loop started before the mate's erase ended");
    check(count_ops(EP_RETRY_READ, 2) == 2 && count_ops(EP_RETRY_RESTORE, 2) == 1, "retry steps or restore missing");
    check(retire_count[1] == 1 && retire_count[2] == 1, "erase or read not retired once");
  endtask

  // recovery on a CE with a parked erase and target-scope retry: resume and finish first
  task automatic test_r1_parked_retry();
    int first_retry;
    enable_suspend(0);
    enable_retry(0, 1'b1);
    cfg_lun_limits[0] = '{suspend_limit: 3'd3, reads_per_suspend: 3'd2, bypass_limit: 4'd15};
    erase_latency = 1500;
    retry_plan[2] = 2;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    wait_cycles(40);
    enqueue(2, CLS_READ, 0, 0, 0, 5);
    enqueue(3, CLS_READ, 0, 0, 0, 6);
    wait_cycles(5);
    enqueue(4, CLS_READ, 0, 0, 1, 7);
    wait_idle();
    first_retry = first_op(EP_RETRY_READ, 2);
    check(suspend_total >= 1 && first_retry > 0, "no suspension or no retry");
    check(first_op(EP_RESUME, 1) > 0 && first_op(EP_RESUME, 1) < first_retry, "parked erase not resumed before the retry");
    check(cmds[1].final_cycle < first_retry, "erase not finished before the retry loop");
    foreach (op_log[i]) begin
      if (op_log[i].cycle > first_retry && op_log[i].cycle < cmds[2].final_cycle && op_log[i].tag != 2) begin
        fail($sformatf("%s tag %0d went during the recovery", op_log[i].entry.name(), op_log[i].tag));
      end
    end
    check(cmds[3].final_seen && cmds[4].final_seen, "reads after the recovery stuck");
  endtask

  // both LUNs of a CE fail together: one recovery at a time, no deadlock
  task automatic test_r1_both_luns_fail();
    int end0;
    int end1;
    enable_retry(0, 1'b1);
    retry_plan[1] = 2;
    retry_plan[2] = 2;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    enqueue(2, CLS_READ, 0, 0, 1, 3);
    enqueue(3, CLS_READ, 0, 0, 0, 4);
    enqueue(4, CLS_READ, 0, 0, 1, 4);
    wait_idle();
    check(count_ops(EP_RETRY_READ, 1) == 2 && count_ops(EP_RETRY_READ, 2) == 2, "retry steps missing");
    check(count_ops(EP_RETRY_RESTORE, 1) == 1 && count_ops(EP_RETRY_RESTORE, 2) == 1, "restores missing");
    end0 = first_op(EP_RETRY_RESTORE, 1);
    end1 = first_op(EP_RETRY_RESTORE, 2);
    if (end0 < end1) begin
      check(first_op(EP_RETRY_READ, 2) > end0, "recoveries of one CE overlapped");
    end else begin
      check(first_op(EP_RETRY_READ, 1) > end1, "recoveries of one CE overlapped");
    end
    check(cmds[3].final_seen && cmds[4].final_seen, "reads behind the recoveries stuck");
  endtask

  // die reset during a retry loop: entry 0 of the read's epoch is restored before new work
  task automatic test_r5_reset_in_retry();
    int restore_at;
    enable_retry(0, 1'b0);
    retry_plan[1] = 4;
    cfg_ch_epoch[0] <= 8'd4;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    wait_dispatch(1);
    cfg_ch_epoch[0] <= 8'd5;
    while (retry_seen[1] < 2) @(posedge clk);
    hold_lun[0] = 1'b1;
    wait_cycles(5);
    enqueue(2, CLS_RESET, 0, 0, 1, 0);
    enqueue(3, CLS_READ, 0, 0, 0, 8);
    wait_dispatch(2);
    hold_lun[0] = 1'b0;
    wait_idle();
    restore_at = first_op(EP_RETRY_RESTORE, 1, 0, cmds[2].dispatch_cycle);
    check(cmds[1].final_seen && cmds[1].final_cycle <= cmds[2].final_cycle, "read not stopped by the reset");
    check(restore_at > cmds[2].final_cycle, "no restore after the reset");
    foreach (op_log[i]) begin
      if (op_log[i].entry == EP_RETRY_RESTORE && op_log[i].cycle == restore_at) begin
        check(op_log[i].epoch == 4, $sformatf("restore on epoch %0d, read had 4", op_log[i].epoch));
      end
    end
    check(cmds[3].dispatch_cycle > restore_at, "new read went before the restore");
    check(sched_cfg_bank_busy[0][0] == 1'b0, "bank of the restore still busy");
  endtask

  // a commit between the scope check and the sequencer's fetch moves neither epoch nor scope
  task automatic test_r6_epoch_scope();
    cfg_ch_entries[0][1][EP_FEATURE].target_scope = 1'b1;
    cfg_ch_entries[0][0][EP_FEATURE].target_scope = 1'b0;
    hold_lun[1] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 1, 2);
    wait_dispatch(1);
    seq_ready_force[0] = 1'b0;
    enqueue(2, CLS_FEATURE, 0, 0, 0, 0);
    while (!sched_seq_valid[0]) @(posedge clk);
    cfg_ch_epoch[0] <= 8'd1;
    wait_cycles(4);
    check(sched_seq_op[0].epoch == 8'd0 && sched_seq_op[0].tag == 8'd2, "feature op moved to the new epoch");
    seq_ready_force[0] = 1'b1;
    wait_dispatch(2);
    enqueue(3, CLS_FEATURE, 0, 0, 0, 0);
    wait_cycles(200);
    check(cmds[3].dispatch_cycle < 0, "target-scope feature op went while the mate was busy");
    release_lun(1);
    wait_idle();
    check(cmds[2].epoch == 0 && cmds[3].epoch == 1, "epochs not latched with the scope");
  endtask

  // SWEEP_BUSY clears once the last marked entry is gone, with the channel still offline
  task automatic test_sweep_offline_clear();
    int cleared;
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 5);
    wait_dispatch(1);
    enqueue(2, CLS_READ, 0, 0, 0, 5);
    enqueue(3, CLS_READ, 0, 0, 0, 6);
    enqueue(4, CLS_PROGRAM, 0, 0, 0, 7);
    enqueue(5, CLS_READ, 1, 0, 0, 6);
    cfg_ch_offline[0] <= 1'b1;
    wait_cycles(40);
    check(sched_cfg_sweep_busy[0], "sweep not busy while an entry waits behind the erase");
    check(!sched_cfg_sweep_busy[1], "sweep busy on the channel that stays online");
    check(cmds[3].cmpl_status == ST_ABORTED_CODE && cmds[4].cmpl_status == ST_ABORTED_CODE,
          "queued heads not aborted");
    check(cmds[2].cmpl_cycle < 0, "entry behind the erase aborted before the erase ended");
    release_lun(0);
    wait_idle();
    check(cmds[2].cmpl_status == ST_ABORTED_CODE, "entry behind the erase not aborted");
    cleared = 0;
    for (int n = 0; n < 20 && !cleared; n++) begin
      @(posedge clk);
      cleared = !sched_cfg_sweep_busy[0];
    end
    check(cleared, "SWEEP_BUSY stays high with no marked entry left");
    check(cfg_ch_offline[0], "channel left offline during the check");
    cfg_ch_offline[0] <= 1'b0;
    wait_cycles(2);
    cfg_ch_abort[0] <= 1'b1;
    @(posedge clk);
    cfg_ch_abort[0] <= 1'b0;
    wait_cycles(3);
    check(!sched_cfg_sweep_busy[0], "SWEEP_BUSY set by an abort with nothing queued");
    enqueue(6, CLS_READ, 0, 0, 0, 6);
    wait_idle();
    check(cmds[6].dispatch_cycle > 0, "channel does not run after it came back online");
  endtask

  // a read with tag 255 among a stream of lower-tag reads to other blocks of its LUN
  localparam int FAIR_TAGS = 10;

  int lun0_read_picks;

  always @(posedge clk) begin
    if (rst_n && sched_seq_valid[0] && seq_sched_ready[0] && sched_seq_op[0].entry == EP_READ
        && sched_seq_op[0].lun == '0) begin
      lun0_read_picks++;
    end
  end

  task automatic test_fair_pick();
    int picks_at_enqueue;
    int picks_before;
    int next_block;
    int refills;
    hold_lun[0] = 1'b1;
    for (int t = 0; t < FAIR_TAGS; t++) enqueue(t, CLS_READ, 0, 0, 0, t);
    wait_dispatch(0);
    picks_at_enqueue = lun0_read_picks;
    enqueue(255, CLS_READ, 0, 0, 0, 100);
    release_lun(0);
    next_block = FAIR_TAGS;
    refills = 0;
    while (cmds[255].dispatch_cycle < 0 && refills < 400) begin
      for (int t = 0; t < FAIR_TAGS; t++) begin
        if (cmds[t].final_seen && !dut.entry_valid[t] && cycle > cmds[t].final_cycle + 2) begin
          enqueue(t, CLS_READ, 0, 0, 0, next_block);
          next_block = (next_block == 99) ? FAIR_TAGS : next_block + 1;
          refills++;
        end
      end
      @(posedge clk);
    end
    picks_before = lun0_read_picks - picks_at_enqueue - 1;
    wait_idle();
    check(cmds[255].dispatch_cycle > 0, "tag 255 never dispatched");
    check(refills < 400, "tag 255 waited through the whole stream");
    check(picks_before <= FAIR_TAGS - 1,
          $sformatf("tag 255 waited %0d picks, bound is one per other tag (%0d)", picks_before, FAIR_TAGS - 1));
  endtask

  // buffers while an erase runs on the channel
  localparam int STREAM_TAGS = 3;

  int ch0_releases[$];

  always @(posedge clk) begin
    if (rst_n && dmover_sched_release_valid && sched_dmover_release_ready && dmover_sched_release.ch == '0) begin
      ch0_releases.push_back(cycle);
    end
  end

  task automatic refill_streams(input int first_tag, inout int next_block);
    for (int s = 0; s < STREAM_TAGS; s++) begin
      if (cmds[first_tag + s].final_seen && !dut.entry_valid[first_tag + s] && cycle > cmds[first_tag + s].final_cycle + 2) begin
        enqueue(first_tag + s, CLS_READ, 0, 1 + s, 0, next_block);
        next_block = (next_block == 90) ? 31 : next_block + 1;
      end
    end
  endtask

  // a read waiting to suspend takes the next released buffer ahead of a waiting read of another CE
  task automatic test_suspend_next_buffer();
    int sent;
    int next_block;
    int suspend_at;
    int release_at;
    enable_suspend(0);
    op_latency = 3000;
    release_delay = 200;
    erase_latency = 20_000;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    for (int s = 0; s < STREAM_TAGS; s++) enqueue(20 + s, CLS_READ, 0, 1 + s, 0, 30);
    wait_cycles(300);
    enqueue(2, CLS_READ, 0, 0, 0, 5);
    sent = cycle;
    next_block = 31;
    while (!cmds[1].final_seen && cycle < sent + 40_000) begin
      refill_streams(20, next_block);
      @(posedge clk);
    end
    wait_idle(60_000);
    suspend_at = first_op(EP_SUSPEND, 1);
    release_at = -1;
    foreach (ch0_releases[i]) begin
      if (release_at < 0 && ch0_releases[i] > sent) release_at = ch0_releases[i];
    end
    $display("read sent %0d, first release %0d, suspend %0d, read dispatched %0d, erase final %0d", sent, release_at,
             suspend_at, cmds[2].dispatch_cycle, cmds[1].final_cycle);
    check(release_at > 0 && suspend_at > release_at && suspend_at < release_at + 20,
          "suspend not dispatched within 20 cycles of the first buffer release");
    check(cmds[2].dispatch_cycle > 0 && cmds[2].dispatch_cycle < cmds[1].final_cycle, "read waited for the erase");
    check(first_op(EP_READ, 22) > suspend_at, "the waiting read of CE 3 took the buffer before the suspend");
  endtask

  // with no read for the erasing LUN, reads of other CEs use both buffers at once
  task automatic test_reads_beside_erase();
    enable_suspend(0);
    op_latency = 3000;
    release_delay = 200;
    erase_latency = 20_000;
    enqueue(1, CLS_ERASE, 0, 0, 0, 1);
    wait_dispatch(1);
    enqueue(20, CLS_READ, 0, 1, 0, 30);
    enqueue(21, CLS_READ, 0, 2, 0, 30);
    wait_dispatch(20);
    wait_dispatch(21, 10_000);
    wait_idle(60_000);
    check(cmds[21].dispatch_cycle > 0 && cmds[21].dispatch_cycle < cmds[20].final_cycle,
          "the second read waited for the first one's buffer while the erase ran");
    check(cmds[20].final_cycle < cmds[1].final_cycle, "the reads did not run during the erase");
  endtask

  // die reset while a read waits between two retry steps, nothing of it in the sequencer
  int reset_abort_seen[NUM_TAGS];

  always @(posedge clk) begin
    if (rst_n && seq_sched_evt_valid[0] && sched_seq_evt_ready[0] && seq_sched_evt[0].kind == EVT_RESET_ABORT) begin
      reset_abort_seen[seq_sched_evt[0].tag]++;
    end
  end

  task automatic test_reset_between_steps();
    int requested;
    int step_at;
    int reset_at;
    int restore_at;
    enable_retry(0, 1'b0);
    retry_plan[1] = 4;
    rrm_delay = 300;
    cfg_ch_epoch[0] <= 8'd4;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    wait_dispatch(1);
    cfg_ch_epoch[0] <= 8'd5;
    while (!(retry_seen[1] >= 2 && !ctx[0].busy && retry_fifo.size() > 0)) @(posedge clk);
    wait_cycles(20);
    check(!ctx[0].busy && !dut.lun_q[0].seq_busy, "read still in the sequencer");
    requested = cycle;
    enqueue(2, CLS_RESET, 0, 0, 1, 0);
    enqueue(3, CLS_READ, 0, 0, 0, 8);
    wait_idle();
    step_at = first_op(EP_RETRY_READ, 1, 0, requested);
    reset_at = first_op(EP_RESET, 2);
    restore_at = first_op(EP_RETRY_RESTORE, 1, 0, reset_at);
    check(reset_abort_seen[1] == 1, "read not stopped by the reset");
    check(count_ops(EP_RETRY_READ, 1) == 3, $sformatf("%0d retry steps, expected 3", count_ops(EP_RETRY_READ, 1)));
    check(step_at > 0 && reset_at > step_at, "reset did not follow the read's next step");
    check(reset_at - requested < 300 + 60, $sformatf("reset waited %0d clocks", reset_at - requested));
    check(restore_at > cmds[2].final_cycle, "no restore after the reset");
    foreach (op_log[i]) begin
      if (op_log[i].entry == EP_RETRY_RESTORE && op_log[i].cycle == restore_at) begin
        check(op_log[i].epoch == 4, $sformatf("restore on epoch %0d, read had 4", op_log[i].epoch));
      end
    end
    check(cmds[3].dispatch_cycle > restore_at, "new read went before the restore");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy");
  endtask

  // a suspend pick that reaches P3 in the clock its op's terminal event lands parks nothing
  int suspend_meets_end;

  always @(posedge clk) begin
    if (rst_n && dut.p3_valid_q && dut.p3_action_q == pnf_sched_pkg::ACT_SUSPEND && dut.ev_seq_q
        && dut.ev_lun_q == dut.p3_lun_q && dut.ev_q.kind == EVT_DONE) begin
      suspend_meets_end++;
    end
  end

  task automatic test_suspend_meets_end();
    enable_suspend(0);
    erase_latency = 100;
    for (int d = 0; d < 24; d++) begin
      enqueue(1, CLS_ERASE, 0, 0, 0, 1);
      wait_dispatch(1);
      wait_cycles(88 + d);
      enqueue(2, CLS_READ, 0, 0, 0, 5);
      wait_idle();
      check(retire_count[1] == d + 1, $sformatf("offset %0d: erase retired %0d times", d, retire_count[1] - d));
      check(!dut.lun_q[0].park_valid, $sformatf("offset %0d: park left behind", d));
    end
    check(suspend_meets_end > 0, "no suspend pick met the end of its erase");
  endtask

  // multi-plane erase pairs
  task automatic enable_mp(input int ch, input bit on = 1'b1);
    for (int b = 0; b < 2; b++) begin
      cfg_ch_entries[ch][b][EP_MP_FIRST] = '{valid: on, target_scope: 1'b0, pc: 6'd41};
    end
  endtask

  int erase_status_tag[NUM_TAGS];

  always @(posedge clk) begin
    if (rst_n && seq_sched_evt_valid[0] && sched_seq_evt_ready[0] && seq_sched_evt[0].entry == EP_ERASE
        && seq_sched_evt[0].kind == EVT_DONE) begin
      erase_status_tag[seq_sched_evt[0].tag] = int'(seq_sched_evt[0].status);
    end
  end

  // hold LUN 0 with a read so that both erases are queued before either is picked
  task automatic queue_erases(input int hold_tag, input int first, input int first_block, input bit first_mp,
                              input int second, input int second_block, input bit second_mp);
    hold_lun[0] = 1'b1;
    enqueue(hold_tag, CLS_READ, 0, 0, 0, 40 + hold_tag);
    wait_dispatch(hold_tag);
    enqueue(first, CLS_ERASE, 0, 0, 0, first_block, 0, first_mp);
    enqueue(second, CLS_ERASE, 0, 0, 0, second_block, 0, second_mp);
    wait_cycles(20);
    release_lun(0);
    wait_idle();
  endtask

  task automatic test_mp_erase_pair();
    enable_mp(0);
    fail_tag[3] = 1'b1;
    queue_erases(1, 2, 2, 1'b1, 3, 3, 1'b1);
    fail_tag[3] = 1'b0;
    check(pair_ops == 1 && count_ops(EP_ERASE) == 1, $sformatf("%0d pairs in %0d erase ops, expected one pair",
                                                               pair_ops, count_ops(EP_ERASE)));
    check(cmds[2].dispatch_cycle == cmds[3].dispatch_cycle && cmds[2].dispatch_cycle > 0, "halves not sent together");
    check(erase_status_tag[2] == 0 && erase_status_tag[3] == 2, "halves do not carry their own status");
    check(retire_count[2] == 1 && retire_count[3] == 1, "a half retired other than once");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy after the pair");

    // same plane, one flag missing, pairing switched off in the bank
    queue_erases(4, 5, 4, 1'b1, 6, 6, 1'b1);
    queue_erases(7, 8, 2, 1'b1, 9, 3, 1'b0);
    enable_mp(0, 1'b0);
    queue_erases(10, 11, 2, 1'b1, 12, 3, 1'b1);
    check(pair_ops == 1, $sformatf("%0d pairs, only the first case may pair", pair_ops));
    check(count_ops(EP_ERASE) == 7, $sformatf("%0d erase ops, expected 7", count_ops(EP_ERASE)));
  endtask

  // a timed-out erase pair asks for one die reset, even when its two events are spaced
  bit space_timeouts;

  always @(posedge clk) begin
    if (rst_n && space_timeouts && seq_sched_evt_valid[0] && sched_seq_evt_ready[0]
        && seq_sched_evt[0].kind == EVT_TIMEOUT) begin
      evt_stall[0] <= 1'b1;
      fork
        begin
          repeat (30) @(posedge clk);
          evt_stall[0] <= 1'b0;
        end
      join_none
    end
  end

  task automatic test_mp_pair_timeout();
    enable_mp(0);
    space_timeouts = 1'b1;
    timeout_lun[0] = 1'b1;
    queue_erases(1, 2, 2, 1'b1, 3, 3, 1'b1);
    space_timeouts = 1'b0;
    check(pair_ops == 1, "the erases did not form a pair");
    check(retire_count[2] == 1 && retire_count[3] == 1, "a half of the timed-out pair retired other than once");
    check(count_ops(EP_LUN_RESET) == 1, $sformatf("%0d die resets after the pair's timeout, expected 1",
                                                  count_ops(EP_LUN_RESET)));
  endtask

  // an abort before the pair is picked aborts both halves, after it both run to their end
  task automatic test_mp_pair_abort();
    enable_mp(0);
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_READ, 0, 0, 0, 40);
    wait_dispatch(1);
    enqueue(2, CLS_ERASE, 0, 0, 0, 2, 0, 1'b1);
    enqueue(3, CLS_ERASE, 0, 0, 0, 3, 0, 1'b1);
    cfg_ch_abort[0] <= 1'b1;
    @(posedge clk);
    cfg_ch_abort[0] <= 1'b0;
    release_lun(0);
    wait_idle();
    check(cmds[2].cmpl_status == ST_ABORTED_CODE && cmds[3].cmpl_status == ST_ABORTED_CODE, "queued pair not aborted");
    check(cmds[2].dispatch_cycle < 0 && cmds[3].dispatch_cycle < 0 && pair_ops == 0, "aborted pair dispatched");

    hold_lun[0] = 1'b1;
    enqueue(10, CLS_READ, 0, 0, 0, 40);
    wait_dispatch(10);
    enqueue(4, CLS_ERASE, 0, 0, 0, 6, 0, 1'b1);
    enqueue(5, CLS_ERASE, 0, 0, 0, 7, 0, 1'b1);
    enqueue(6, CLS_READ, 0, 0, 0, 6);
    release_lun(0);
    while (ctx[0].busy) @(posedge clk);
    hold_lun[0] = 1'b1;
    wait_dispatch(4);
    wait_cycles(10);
    cfg_ch_abort[0] <= 1'b1;
    @(posedge clk);
    cfg_ch_abort[0] <= 1'b0;
    release_lun(0);
    wait_idle();
    check(pair_ops == 1, "second pair not formed");
    check(erase_status_tag[4] == 0 && erase_status_tag[5] == 0 && cmds[4].cmpl_status < 0 && cmds[5].cmpl_status < 0,
          "running pair did not complete normally");
    check(cmds[6].cmpl_status == ST_ABORTED_CODE, "read behind the running pair not aborted");
  endtask

  // a pair suspended for a read is parked, resumed and ends once per half
  task automatic test_mp_pair_suspend();
    enable_mp(0);
    enable_suspend(0);
    erase_latency = 600;
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_READ, 0, 0, 0, 40);
    wait_dispatch(1);
    enqueue(2, CLS_ERASE, 0, 0, 0, 2, 0, 1'b1);
    enqueue(3, CLS_ERASE, 0, 0, 0, 3, 0, 1'b1);
    wait_cycles(20);
    release_lun(0);
    wait_dispatch(2);
    wait_cycles(40);
    enqueue(4, CLS_READ, 0, 0, 0, 9);
    wait_idle();
    check(pair_ops == 1, "erases not paired");
    check(suspend_total == 1 && resume_total == 1, $sformatf("%0d suspends, %0d resumes", suspend_total, resume_total));
    check(cmds[4].dispatch_cycle < cmds[2].final_cycle, "read did not run inside the suspension");
    check(retire_count[2] == 1 && retire_count[3] == 1, "a half retired other than once");
    check(!dut.lun_q[0].park_valid && !dut.lun_q[0].own_valid, "LUN not released after the pair");
  endtask

  // rrm's final follows the restore request and retires the read, while the owed restore keeps the LUN
  int retire_cycle[NUM_TAGS];

  always @(posedge clk) begin
    if (rst_n && dut.retire_valid) retire_cycle[dut.retire_tag] = cycle;
  end

  task automatic test_final_before_restore();
    int restore_at;
    enable_retry(0, 1'b0);
    rrm_delay = 30;
    retry_plan[1] = 1;
    enqueue(1, CLS_READ, 0, 0, 0, 4);
    while (count_ops(EP_RETRY_READ, 1) == 0) @(posedge clk);
    while (ctx[0].busy) @(posedge clk);

    // a read of another LUN fills the op register while the sequencer takes nothing
    seq_ready_force[0] = 1'b0;
    enqueue(2, CLS_READ, 0, 1, 0, 4);
    enqueue(3, CLS_READ_ID, 0, 0, 1, 0);
    while (final_q.size() == 0 && !cmds[1].final_seen) @(posedge clk);
    wait_cycles(40);
    check(count_ops(EP_RETRY_RESTORE, 1) == 0, "restore dispatched with the sequencer stalled");
    check(retire_cycle[1] > 0, "read not retired at its final");
    check(dut.restore_hold[0], "LUN released before its restore was dispatched");
    seq_ready_force[0] = 1'b1;
    wait_idle();
    for (int n = 0; n < 2000 && dut.restore_hold[0]; n++) @(posedge clk);
    restore_at = first_op(EP_RETRY_RESTORE, 1);
    check(restore_at > 0, "restore never dispatched");
    check(cmds[3].dispatch_cycle > restore_at, "target-scope op ran before the restore");

    // the restore request and the final overtake the last retry step's own event
    begin
      pnf_retry_req_t req;
      retry_plan[5] = 1;
      enqueue(5, CLS_READ, 0, 0, 0, 6);
      while (count_ops(EP_RETRY_READ, 5) == 0) @(posedge clk);
      evt_stall[0] = 1'b1;
      rrm_manual = 1'b1;
      while (ctx[0].busy) @(posedge clk);
      req = '0;
      req.tag = TAG_W'(5);
      req.restore = 1'b1;
      retry_fifo.push_back('{due: cycle, req: req});
      wait_cycles(40);
      evt_stall[0] = 1'b0;
      wait_cycles(10);
      rrm_manual = 1'b0;
      wait_idle();
      for (int n = 0; n < 2000 && dut.restore_hold[0]; n++) @(posedge clk);
      restore_at = first_op(EP_RETRY_RESTORE, 5);
      check(restore_at > 0, "restore lost when its final overtook the step's event");
      check(retire_count[5] == 1, "read not retired exactly once");
    end
  endtask

  // owed restores
  int restore_end_cycle[NUM_TAGS];
  bit watch_bank0;
  int bank0_gaps;

  always @(posedge clk) begin
    if (rst_n && seq_sched_evt_valid[0] && sched_seq_evt_ready[0] && seq_sched_evt[0].entry == EP_RETRY_RESTORE
        && seq_sched_evt[0].kind != EVT_RESET_ABORT) begin
      restore_end_cycle[seq_sched_evt[0].tag] = cycle;
    end
    if (rst_n && watch_bank0 && !sched_cfg_bank_busy[0][0]) bank0_gaps++;
  end

  function automatic int restore_epoch(input int tag);
    foreach (op_log[i]) begin
      if (op_log[i].entry == EP_RETRY_RESTORE && op_log[i].tag == tag) return op_log[i].epoch;
    end
    return -1;
  endfunction

  // a die reset stops a retry step and the channel commits during the reset: bank 0 stays busy until
  // the restore of epoch 4 has ended
  task automatic test_restore_reset_commit();
    int restore_at;
    enable_retry(0, 1'b0);
    retry_plan[1] = 4;
    restore_latency = 300;
    cfg_ch_epoch[0] <= 8'd4;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    wait_dispatch(1);
    while (retry_seen[1] < 2) @(posedge clk);
    hold_lun[0] = 1'b1;
    wait_cycles(5);
    enqueue(2, CLS_RESET, 0, 0, 1, 0);
    enqueue(3, CLS_READ, 0, 0, 0, 8);
    wait_dispatch(2);
    hold_lun[0] = 1'b0;
    watch_bank0 = 1'b1;
    wait_cycles(3);
    cfg_ch_epoch[0] <= 8'd5;
    for (int n = 0; n < 5000 && restore_end_cycle[1] == 0; n++) @(posedge clk);
    watch_bank0 = 1'b0;
    wait_idle();
    restore_at = first_op(EP_RETRY_RESTORE, 1);
    check(reset_abort_seen[1] == 1 && cmds[1].final_cycle <= cmds[2].final_cycle, "read not stopped by the reset");
    check(restore_at > cmds[2].final_cycle && restore_end_cycle[1] > restore_at, "no restore after the reset");
    check(restore_epoch(1) == 4, $sformatf("restore on epoch %0d, read had 4", restore_epoch(1)));
    check(bank0_gaps == 0, $sformatf("bank 0 free for %0d clocks while its restore was owed", bank0_gaps));
    check(cmds[3].dispatch_cycle > restore_end_cycle[1], "new read went before the restore ended");
    check(cmds[3].epoch == 5, "new read not on the committed epoch");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy after the restore");
  endtask

  // a retry step times out: the read ends, the automatic die reset runs, then the restore on the read's epoch
  task automatic test_restore_after_timeout();
    int reset_at;
    int restore_at;
    enable_retry(0, 1'b0);
    retry_plan[1] = 4;
    cfg_ch_epoch[0] <= 8'd4;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    wait_dispatch(1);
    while (!(ctx[0].busy && ctx[0].entry == EP_RETRY_READ)) @(posedge clk);
    timeout_lun[0] = 1'b1;
    enqueue(3, CLS_READ, 0, 0, 0, 8);
    while (!cmds[1].final_seen) @(posedge clk);
    watch_bank0 = 1'b1;
    cfg_ch_epoch[0] <= 8'd5;
    for (int n = 0; n < 5000 && restore_end_cycle[1] == 0; n++) @(posedge clk);
    watch_bank0 = 1'b0;
    wait_idle();
    reset_at = first_op(EP_LUN_RESET, 1);
    restore_at = first_op(EP_RETRY_RESTORE, 1);
    check(count_ops(EP_LUN_RESET) == 1 && reset_at > 0, "no single automatic die reset after the timeout");
    check(restore_at > reset_at && restore_end_cycle[1] > restore_at, "no restore after the automatic reset");
    check(restore_epoch(1) == 4, $sformatf("restore on epoch %0d, read had 4", restore_epoch(1)));
    check(bank0_gaps == 0, $sformatf("bank 0 free for %0d clocks while its restore was owed", bank0_gaps));
    check(cmds[3].dispatch_cycle > restore_end_cycle[1], "new read went before the restore ended");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy after the restore");
  endtask

  // a LUN-scope restore leaves the mate free to suspend its erase, and a target-scope restore holds the
  // mate, whose suspension read ends before the loop starts
  task automatic test_restore_mate_suspend();
    int suspend_at;
    enable_suspend(0);
    enable_retry(0, 1'b0);
    retry_plan[1] = 1;
    restore_latency = 600;
    erase_latency = 2000;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    while (first_op(EP_RETRY_RESTORE, 1) < 0) @(posedge clk);
    enqueue(2, CLS_ERASE, 0, 0, 1, 5);
    wait_dispatch(2);
    wait_cycles(20);
    enqueue(3, CLS_READ, 0, 0, 1, 6);
    wait_dispatch(3);
    wait_idle();
    suspend_at = first_op(EP_SUSPEND, 2);
    check(cmds[2].dispatch_cycle < restore_end_cycle[1], "mate's erase waited for a LUN-scope restore");
    check(suspend_at > 0 && cmds[3].dispatch_cycle < restore_end_cycle[1],
          "mate's suspension waited for a LUN-scope restore");

    // target scope: the mate is inside a suspension when the read asks for its first step
    enable_retry(0, 1'b1);
    restore_end_cycle[11] = 0;
    retry_plan[11] = 1;
    erase_latency = 1500;
    enqueue(10, CLS_ERASE, 0, 0, 1, 5);
    wait_dispatch(10);
    wait_cycles(20);
    hold_lun[1] = 1'b1;
    enqueue(12, CLS_READ, 0, 0, 1, 6);
    while (!(park[1].busy && ctx[1].busy)) @(posedge clk);
    enqueue(11, CLS_READ, 0, 0, 0, 3);
    wait_cycles(300);
    enqueue(13, CLS_ERASE, 0, 0, 1, 7);
    release_lun(1);
    wait_idle();
    check(first_op(EP_RETRY_READ, 11) > cmds[12].final_cycle && first_op(EP_RETRY_READ, 11) > cmds[10].final_cycle,
          "retry step went while the mate was inside its suspension");
    check(first_op(EP_RETRY_RESTORE, 11) > 0 && restore_epoch(11) == 0, "no target-scope restore");
    check(cmds[13].dispatch_cycle > restore_end_cycle[11], "mate took an erase while a target-scope restore held it");
  endtask

  // A LUN-scope retry loop of LUN 0 leaves LUN 1 to the scheduler, so a read to LUN 1 suspends its
  // erase between the loop's steps and the erase is resumed before it ends.
  task automatic test_retry_lun_scope_suspend();
    int first_retry;
    int last_retry;
    int restore_at;
    int suspend_at;
    int arrive_at;
    enable_suspend(0);
    enable_retry(0, 1'b0);
    cfg_lun_limits[1] = '{suspend_limit: 3'd3, reads_per_suspend: 3'd1, bypass_limit: 4'd15};
    erase_latency = 3000;
    retry_plan[2] = 4;
    enqueue(1, CLS_ERASE, 0, 0, 1, 4);
    wait_dispatch(1);
    enqueue(2, CLS_READ, 0, 0, 0, 3);
    while (first_op(EP_RETRY_READ, 2) < 0) @(posedge clk);
    check(dut.recovery_q[0] && !dut.recovery_scope_q[0], "no LUN-scope recovery grant on the CE");
    arrive_at = cycle;
    enqueue(3, CLS_READ, 0, 0, 1, 6);
    wait_idle();

    first_retry = first_op(EP_RETRY_READ, 2);
    last_retry = -1;
    foreach (op_log[i]) begin
      if (op_log[i].entry == EP_RETRY_READ && op_log[i].tag == 2) last_retry = op_log[i].cycle;
    end
    restore_at = first_op(EP_RETRY_RESTORE, 2);
    suspend_at = first_op(EP_SUSPEND, 1);
    check(first_retry > 0 && first_retry < cmds[1].final_cycle, "retry loop waited for the mate's erase");
    check(suspend_at > first_retry && suspend_at < last_retry, "mate's erase not suspended between the loop's steps");
    check(cmds[3].dispatch_cycle > suspend_at && cmds[3].dispatch_cycle - arrive_at < 200,
          $sformatf("mate's read dispatched %0d clocks after it arrived", cmds[3].dispatch_cycle - arrive_at));
    check(first_op(EP_RESUME, 1) > cmds[3].dispatch_cycle && cmds[1].final_cycle > first_op(EP_RESUME, 1),
          "mate's erase not resumed after its read");
    check(count_ops(EP_RETRY_READ, 2) == 4 && count_ops(EP_RETRY_RESTORE, 2) == 1, "retry steps or restore missing");
    check(restore_at > last_retry && restore_epoch(2) == 0, "loop did not end with its restore");
    check(retire_count[1] == 1 && retire_count[2] == 1 && retire_count[3] == 1, "a command not retired once");
  endtask

  // A target-scope loop of LUN 0 waits for the erase of LUN 1. A read to LUN 1 in that wait still
  // suspends the erase, which is resumed and ends before the loop's first step.
  task automatic test_retry_wait_suspend();
    int first_retry;
    int last_retry;
    int restore_at;
    int suspend_at;
    int arrive_at;
    enable_suspend(0);
    enable_retry(0, 1'b1);
    cfg_lun_limits[1] = '{suspend_limit: 3'd3, reads_per_suspend: 3'd2, bypass_limit: 4'd15};
    erase_latency = 2000;
    retry_plan[2] = 2;
    enqueue(1, CLS_ERASE, 0, 0, 1, 4);
    wait_dispatch(1);
    enqueue(2, CLS_READ, 0, 0, 0, 3);
    wait_dispatch(2);
    for (int n = 0; n < 2000 && !dut.recovery_q[0]; n++) @(posedge clk);
    wait_cycles(100);
    check(dut.recovery_q[0] && dut.recovery_scope_q[0], "no target-scope recovery grant on the CE");
    check(first_op(EP_RETRY_READ, 2) < 0, "retry step went while the CE mate erased");
    arrive_at = cycle;
    enqueue(3, CLS_READ, 0, 0, 1, 6);
    wait_idle();

    first_retry = first_op(EP_RETRY_READ, 2);
    last_retry = -1;
    foreach (op_log[i]) begin
      if (op_log[i].entry == EP_RETRY_READ && op_log[i].tag == 2) last_retry = op_log[i].cycle;
    end
    restore_at = first_op(EP_RETRY_RESTORE, 2);
    suspend_at = first_op(EP_SUSPEND, 1);
    check(suspend_at > arrive_at && cmds[3].dispatch_cycle - arrive_at < 200,
          $sformatf("mate's read dispatched %0d clocks after it arrived", cmds[3].dispatch_cycle - arrive_at));
    check(first_op(EP_RESUME, 1) > cmds[3].dispatch_cycle, "mate's erase not resumed after its read");
    check(first_retry > cmds[1].final_cycle && first_retry > cmds[3].final_cycle,
          "retry step went before the mate was idle");
    check(count_ops(EP_RETRY_READ, 2) == 2 && count_ops(EP_RETRY_RESTORE, 2) == 1, "retry steps or restore missing");
    check(restore_at > last_retry && restore_epoch(2) == 0, "loop did not end with its restore");
    foreach (op_log[i]) begin
      if (op_log[i].cycle > first_retry && op_log[i].cycle < restore_at && op_log[i].tag != 2) begin
        fail($sformatf("%s tag %0d went during a target-scope loop", op_log[i].entry.name(), op_log[i].tag));
      end
    end
    check(retire_count[1] == 1 && retire_count[2] == 1 && retire_count[3] == 1, "a command not retired once");
  endtask

  // the read retires at its final, so intake stays open while its restore is owed or running
  task automatic test_intake_during_restore();
    int sent;
    int closed;
    enable_retry(0, 1'b0);
    retry_plan[1] = 1;
    restore_latency = 500;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    while (first_op(EP_RETRY_RESTORE, 1) < 0) @(posedge clk);
    wait_cycles(20);
    check(retire_cycle[1] > 0 && restore_end_cycle[1] == 0, "read not retired while its restore ran");
    closed = 0;
    for (int n = 0; n < 100; n++) begin
      @(posedge clk);
      if (!sched_fe_ready) closed++;
    end
    check(closed == 0, $sformatf("intake closed for %0d clocks during the restore", closed));
    sent = cycle;
    retry_plan[1] = 0;
    enqueue(4, CLS_READ, 0, 1, 0, 7);
    enqueue(5, CLS_READ, 0, 0, 0, 9);
    enqueue(1, CLS_READ, 0, 2, 0, 11);
    check(cycle - sent < 10, $sformatf("three descriptors took %0d clocks", cycle - sent));
    wait_dispatch(4);
    wait_dispatch(1);
    check(restore_end_cycle[1] == 0, "reads of other CEs waited for the restore");
    wait_idle();
    check(cmds[5].dispatch_cycle > restore_end_cycle[1], "read of the restoring LUN went before the restore ended");
  endtask

  // a suspend pick against the first terminal event of an erase pair, whose second event is held back
  bit pair_watch;
  bit first_half_sent;
  int half_event_cycle;
  int suspend_commit_cycle;
  int pair_meets_half;
  int pair_after_half;

  always @(posedge clk) begin
    if (rst_n && pair_watch) begin
      if (seq_sched_evt_valid[0] && sched_seq_evt_ready[0] && seq_sched_evt[0].entry == EP_ERASE
          && seq_sched_evt[0].kind == EVT_DONE && !first_half_sent) begin
        first_half_sent = 1'b1;
        evt_stall[0] <= 1'b1;
        fork
          begin
            repeat (30) @(posedge clk);
            evt_stall[0] <= 1'b0;
          end
        join_none
      end
      if (dut.ev_seq_q && dut.ev_lun_q == 0 && dut.ev_q.kind == EVT_DONE && dut.ev_q.entry == EP_ERASE
          && half_event_cycle < 0) begin
        half_event_cycle = cycle;
      end
      if (dut.p3_valid_q && dut.p3_action_q == pnf_sched_pkg::ACT_SUSPEND && dut.p3_lun_q == 0) begin
        if (half_event_cycle == int'(cycle)) pair_meets_half++;
        if (dut.lun_q[0].half_ended) pair_after_half++;
        if (dut.u_commit.commit_ok) suspend_commit_cycle = cycle;
      end
    end
  end

  task automatic test_pair_suspend_meets_end();
    enable_mp(0);
    enable_suspend(0);
    erase_latency = 100;
    pair_watch = 1'b1;
    for (int d = 0; d < 24; d++) begin
      first_half_sent = 1'b0;
      half_event_cycle = -1;
      suspend_commit_cycle = -1;
      hold_lun[0] = 1'b1;
      enqueue(1, CLS_READ, 0, 0, 0, 40);
      wait_dispatch(1);
      enqueue(2, CLS_ERASE, 0, 0, 0, 2, 0, 1'b1);
      enqueue(3, CLS_ERASE, 0, 0, 0, 3, 0, 1'b1);
      wait_cycles(20);
      release_lun(0);
      wait_dispatch(2);
      wait_cycles(90 + d);
      enqueue(4, CLS_READ, 0, 0, 0, 5);
      wait_idle();
      check(retire_count[2] == d + 1 && retire_count[3] == d + 1,
            $sformatf("offset %0d: a half of the pair retired other than once", d));
      check(half_event_cycle > 0 && (suspend_commit_cycle < 0 || suspend_commit_cycle < half_event_cycle),
            $sformatf("offset %0d: suspend committed at %0d after the first half ended at %0d", d,
                      suspend_commit_cycle, half_event_cycle));
      check(!dut.lun_q[0].park_valid && !dut.lun_q[0].own_valid, $sformatf("offset %0d: LUN left held", d));
      check(cmds[4].final_seen, $sformatf("offset %0d: read not final", d));
    end
    $display("suspend picks: %0d in the clock of the first half's event, %0d after it", pair_meets_half,
             pair_after_half);
    pair_watch = 1'b0;
    check(pair_meets_half > 0 && pair_after_half > 0, "no suspend pick met the first half's event");
  endtask

  // an event in the clock after a commit on the same LUN: the erase ends after its suspend commit, and a
  // read's final that releases its chain successor comes after a program is staged on the LUN
  int end_after_suspend;
  int final_after_stage;
  bit suspend_commit_q;
  bit stage_commit_q;

  always @(posedge clk) begin
    if (rst_n && dut.ev_seq_q && dut.ev_lun_q == 0 && dut.ev_q.kind == EVT_DONE && dut.ev_q.entry == EP_ERASE
        && suspend_commit_q) begin
      end_after_suspend++;
    end
    if (rst_n && dut.ev_final_q && dut.ev_lun_q == 0 && stage_commit_q) begin
      final_after_stage++;
    end
    suspend_commit_q <= dut.u_commit.commit_ok && dut.p3_lun_q == 0 && dut.p3_action_q == pnf_sched_pkg::ACT_SUSPEND;
    stage_commit_q <= dut.u_commit.commit_ok && dut.p3_lun_q == 0 && dut.p3_action_q == pnf_sched_pkg::ACT_STAGE;
  end

  task automatic test_cr2_event_after_commit();
    enable_suspend(0);
    erase_latency = 100;
    for (int d = 0; d < 24; d++) begin
      enqueue(1, CLS_ERASE, 0, 0, 0, 1);
      wait_dispatch(1);
      wait_cycles(88 + d);
      enqueue(2, CLS_READ, 0, 0, 0, 5);
      wait_idle();
      check(retire_count[1] == d + 1, $sformatf("offset %0d: erase retired %0d times", d, retire_count[1] - d));
      check(!dut.lun_q[0].park_valid && !dut.lun_q[0].own_valid, $sformatf("offset %0d: LUN left held", d));
      check(cmds[2].final_seen, $sformatf("offset %0d: read not final", d));
    end
    check(end_after_suspend > 0, "no erase ended in the clock after its suspend commit");

    rrm_manual = 1'b1;
    for (int d = 0; d < 16; d++) begin
      int staged_at;
      enqueue(10, CLS_READ, 0, 0, 0, 6);
      enqueue(11, CLS_READ, 0, 0, 0, 6);
      wait_dispatch(10);
      while (ctx[0].busy) @(posedge clk);
      wait_cycles(5);
      enqueue(12, CLS_PROGRAM, 0, 0, 0, 9);
      final_q.push_back('{due: cycle + d, final_rec: '{ch: 3'd0, buf_id: cmds[10].buf_id[0], tag: 8'd10,
                                                    retry_steps: '0, fail_map: '0, soft_done: 1'b0}});
      wait_dispatch(11);
      while (ctx[0].busy) @(posedge clk);
      wait_cycles(5);
      final_q.push_back('{due: cycle, final_rec: '{ch: 3'd0, buf_id: cmds[11].buf_id[0], tag: 8'd11,
                                                 retry_steps: '0, fail_map: '0, soft_done: 1'b0}});
      wait_idle();
      check(retire_count[10] == d + 1 && retire_count[11] == d + 1 && retire_count[12] == d + 1,
            $sformatf("offset %0d: a command retired other than once", d));
      check(cmds[11].dispatch_cycle > cmds[10].final_cycle, $sformatf("offset %0d: successor before the final", d));
    end
    rrm_manual = 1'b0;
    check(final_after_stage > 0, "no final came in the clock after a stage commit on its LUN");
  endtask

  // the read's op waits for an assignment held back far longer than its command cycles, and costs one
  // clock when the data mover is ready
  int assign_cycle[NUM_TAGS];

  always @(posedge clk) begin
    if (rst_n && sched_dmover_assign_valid && dmover_sched_assign_ready) assign_cycle[sched_dmover_assign.tag] = cycle;
  end

  task automatic test_assign_wait_long();
    int shown;
    assign_ready_force = 1'b0;
    enqueue(1, CLS_READ, 0, 0, 0, 2);
    shown = 0;
    for (int n = 0; n < 300; n++) begin
      @(posedge clk);
      if (sched_seq_valid[0]) shown++;
    end
    check(shown == 0, $sformatf("read op shown for %0d clocks before its assign was taken", shown));
    assign_ready_force = 1'b1;
    wait_dispatch(1);
    check(cmds[1].dispatch_cycle == assign_cycle[1] + 1,
          $sformatf("read dispatched %0d clocks after its assign", cmds[1].dispatch_cycle - assign_cycle[1]));
    enqueue(2, CLS_READ, 0, 1, 0, 3);
    wait_dispatch(2);
    check(cmds[2].dispatch_cycle == assign_cycle[2] + 1,
          $sformatf("read dispatched %0d clocks after a ready assign", cmds[2].dispatch_cycle - assign_cycle[2]));
    wait_idle();
  endtask

  // read and program pairs
  int program_status_tag[NUM_TAGS];

  always @(posedge clk) begin
    if (rst_n && seq_sched_evt_valid[0] && sched_seq_evt_ready[0] && seq_sched_evt[0].entry == EP_PROGRAM
        && seq_sched_evt[0].kind == EVT_DONE) begin
      program_status_tag[seq_sched_evt[0].tag] = int'(seq_sched_evt[0].status);
    end
  end

  // hold LUN 0 with an erase, which needs no buffer, so that both commands wait before either is picked
  task automatic queue_pair(input pnf_opclass_e opclass, input int hold_tag, input int first, input int first_block,
                            input int second, input int second_block, input int second_page = 5);
    hold_lun[0] = 1'b1;
    enqueue(hold_tag, CLS_ERASE, 0, 0, 0, 40 + hold_tag);
    wait_dispatch(hold_tag);
    enqueue(first, opclass, 0, 0, 0, first_block, 5, 1'b1);
    enqueue(second, opclass, 0, 0, 0, second_block, second_page, 1'b1);
    wait_cycles(20);
    release_lun(0);
    wait_idle();

    // a read's final record reaches the stub before the restore that ends its loop, and the retire
    // follows the LUN's release by a clock
    for (int n = 0; n < 2000 && dut.lun_q[0].own_valid; n++) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic test_mp_read_pair();
    enable_mp(0);
    queue_pair(CLS_READ, 1, 2, 2, 3, 3);
    check(pair_ops == 1 && count_ops(EP_READ) == 1, $sformatf("%0d pairs in %0d read ops, expected one pair",
                                                              pair_ops, count_ops(EP_READ)));
    check(cmds[2].dispatch_cycle == cmds[3].dispatch_cycle && cmds[2].dispatch_cycle > 0, "halves not sent together");
    check(cmds[2].buf_id != cmds[3].buf_id, "halves share a buffer");
    check(retire_count[2] == 1 && retire_count[3] == 1, "a half retired other than once");

    // another page, the same plane, pairing off in the bank
    queue_pair(CLS_READ, 4, 5, 2, 6, 3, 6);
    queue_pair(CLS_READ, 7, 8, 2, 9, 4);
    enable_mp(0, 1'b0);
    queue_pair(CLS_READ, 10, 11, 2, 12, 3);
    enable_mp(0);
    check(pair_ops == 1, $sformatf("%0d pairs, only the first case may pair", pair_ops));
    check(count_ops(EP_READ) == 7, $sformatf("%0d read ops, expected 7", count_ops(EP_READ)));

    // both finals arrive before the pair's two events, and a read waits behind the pair
    hold_lun[0] = 1'b1;
    enqueue(20, CLS_ERASE, 0, 0, 0, 41);
    wait_dispatch(20);
    rrm_manual = 1'b1;
    enqueue(21, CLS_READ, 0, 0, 0, 2, 7, 1'b1);
    enqueue(22, CLS_READ, 0, 0, 0, 3, 7, 1'b1);
    enqueue(23, CLS_READ, 0, 0, 0, 9);
    wait_cycles(20);
    release_lun(0);
    while (!cmds[20].final_seen) @(posedge clk);
    evt_stall[0] = 1'b1;
    wait_dispatch(21);
    while (ctx[0].busy) @(posedge clk);
    final_q.push_back('{due: cycle, final_rec: '{ch: 3'd0, buf_id: cmds[22].buf_id[0], tag: 8'd22,
                                                 retry_steps: '0, fail_map: '0, soft_done: 1'b0}});
    final_q.push_back('{due: cycle, final_rec: '{ch: 3'd0, buf_id: cmds[21].buf_id[0], tag: 8'd21,
                                                 retry_steps: '0, fail_map: '0, soft_done: 1'b0}});
    wait_cycles(30);
    check(cmds[23].dispatch_cycle < 0, "LUN released before the pair's events");
    evt_stall[0] = 1'b0;
    wait_cycles(10);
    rrm_manual = 1'b0;
    wait_idle();
    check(pair_ops == 2, "early-final pair not formed");
    check(retire_count[21] == 1 && retire_count[22] == 1, "an early-final half retired other than once");
    check(cmds[23].dispatch_cycle > 0, "LUN never released after the pair");
    check(!dut.lun_q[0].own_valid && sched_cfg_bank_busy[0] == 2'b00, "LUN or bank still held");
  endtask

  task automatic test_mp_program_pair();
    enable_mp(0);
    fail_tag[3] = 1'b1;
    queue_pair(CLS_PROGRAM, 1, 2, 2, 3, 3);
    fail_tag[3] = 1'b0;
    check(pair_ops == 1 && count_ops(EP_PROGRAM) == 1, $sformatf("%0d pairs in %0d program ops, expected one pair",
                                                                 pair_ops, count_ops(EP_PROGRAM)));
    check(cmds[2].buf_id != cmds[3].buf_id, "halves share a buffer");
    check(program_status_tag[2] == 0 && program_status_tag[3] == 1, "halves do not carry their own status");
    check(retire_count[2] == 1 && retire_count[3] == 1, "a half retired other than once");
    check(buf_owner[0][0] == -1 && buf_owner[0][1] == -1, "buffers not freed after the pair");

    // a staging error on the first half: it completes HOST_ERROR and the second runs alone
    host_error_tag[5] = 1'b1;
    queue_pair(CLS_PROGRAM, 4, 5, 2, 6, 3);
    host_error_tag[5] = 1'b0;
    check(cmds[5].cmpl_status == ST_HOST_ERROR_CODE && cmds[5].dispatch_cycle < 0, "failed half not refused");
    check(cmds[6].dispatch_cycle > 0 && pair_ops == 1 && count_ops(EP_PROGRAM) == 2, "second half did not run alone");

    // and on the second half
    host_error_tag[9] = 1'b1;
    queue_pair(CLS_PROGRAM, 7, 8, 2, 9, 3);
    host_error_tag[9] = 1'b0;
    check(cmds[9].cmpl_status == ST_HOST_ERROR_CODE && cmds[9].dispatch_cycle < 0, "failed half not refused");
    check(cmds[8].dispatch_cycle > 0 && pair_ops == 1 && count_ops(EP_PROGRAM) == 3, "first half did not run alone");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy");
  endtask

  // a read pair with a failing half: only that half retries, alone, after the pair; then both halves fail
  task automatic test_mp_pair_half_fails();
    int end_a;
    int end_b;
    enable_mp(0);
    enable_retry(0, 1'b0);
    retry_plan[3] = 2;
    queue_pair(CLS_READ, 1, 2, 2, 3, 3);
    check(pair_ops == 1, "reads not paired");
    check(count_ops(EP_RETRY_READ, 3) == 2 && count_ops(EP_RETRY_RESTORE, 3) == 1, "failing half not recovered");
    check(count_ops(EP_RETRY_READ, 2) == 0, "good half retried");
    check(first_op(EP_RETRY_READ, 3) > cmds[3].dispatch_cycle, "retry before the pair");
    check(retire_count[2] == 1 && retire_count[3] == 1, "a half retired other than once");

    retry_plan[5] = 2;
    retry_plan[6] = 1;
    queue_pair(CLS_READ, 4, 5, 2, 6, 3);
    check(pair_ops == 2, "second pair not formed");
    check(count_ops(EP_RETRY_READ, 5) == 2 && count_ops(EP_RETRY_READ, 6) == 1, "retry steps missing");
    end_a = first_op(EP_RETRY_RESTORE, 5);
    end_b = first_op(EP_RETRY_RESTORE, 6);
    if (end_a < end_b) begin
      check(first_op(EP_RETRY_READ, 6) > end_a, "retry loops of the two halves interleaved");
    end else begin
      check(first_op(EP_RETRY_READ, 5) > end_b, "retry loops of the two halves interleaved");
    end
    check(retire_count[5] == 1 && retire_count[6] == 1, "a half retired other than once");
    check(!dut.lun_q[0].own_valid && sched_cfg_bank_busy[0] == 2'b00, "LUN or bank still held");
  endtask

  // an abort while a program pair is staged ends both halves without a NAND op
  task automatic test_mp_pair_staged_abort();
    enable_mp(0);
    stage_delay = 200;
    seq_sched_init_done[0] = 1'b0;
    enqueue(2, CLS_PROGRAM, 0, 0, 0, 2, 5, 1'b1);
    enqueue(3, CLS_PROGRAM, 0, 0, 0, 3, 5, 1'b1);
    seq_sched_init_done[0] = 1'b1;
    while (cmds[2].buf_id < 0 || cmds[3].buf_id < 0) @(posedge clk);
    wait_cycles(20);
    cfg_ch_abort[0] <= 1'b1;
    @(posedge clk);
    cfg_ch_abort[0] <= 1'b0;
    wait_idle();
    check(cmds[2].cmpl_status == ST_ABORTED_CODE && cmds[3].cmpl_status == ST_ABORTED_CODE, "staged pair not aborted");
    check(count_ops(EP_PROGRAM) == 0, "aborted pair reached the sequencer");
    check(retire_count[2] == 1 && retire_count[3] == 1, "a half retired other than once");
    stage_delay = 6;
    enqueue(4, CLS_READ, 0, 1, 0, 2);
    enqueue(5, CLS_READ, 0, 2, 0, 2);
    wait_idle();
    check(cmds[4].dispatch_cycle > 0 && cmds[5].dispatch_cycle > 0, "buffers not returned");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy");
  endtask

  // with one buffer taken by a read of another LUN, neither reads nor programs pair
  task automatic test_mp_pair_one_buffer();
    enable_mp(0);
    hold_lun[2] = 1'b1;
    enqueue(1, CLS_READ, 0, 1, 0, 9);
    wait_dispatch(1);
    enqueue(2, CLS_READ, 0, 0, 0, 2, 5, 1'b1);
    enqueue(3, CLS_READ, 0, 0, 0, 3, 5, 1'b1);
    wait_dispatch(2);
    wait_cycles(100);
    check(cmds[3].dispatch_cycle > cmds[2].dispatch_cycle, "second read not after the first");
    enqueue(4, CLS_PROGRAM, 0, 0, 0, 4, 6, 1'b1);
    enqueue(5, CLS_PROGRAM, 0, 0, 0, 5, 6, 1'b1);
    wait_cycles(200);
    release_lun(2);
    wait_idle();
    check(pair_ops == 0, $sformatf("%0d pairs formed with one buffer free", pair_ops));
    check(count_ops(EP_READ) == 3 && count_ops(EP_PROGRAM) == 2, "commands lost");
  endtask

  // random traffic on few blocks, with aborts, on fixed seeds
  task automatic test_random(input int seed, input bit suspend, input bit multi_plane = 1'b0,
                             input bit pair_all = 1'b0);
    int unsigned rng;
    int tags_free[$];
    rng = $urandom(seed);
    if (suspend) begin
      enable_suspend(0);
      enable_suspend(1);
      erase_latency = 600;
      for (int l = 0; l < NUM_LUNS; l++) begin
        cfg_lun_limits[l] = '{suspend_limit: 3'($urandom_range(1, 4)), reads_per_suspend: 3'($urandom_range(1, 3)),
                              bypass_limit: 4'd6};
      end
    end
    if (multi_plane) begin
      enable_mp(0);
      enable_mp(1);
    end
    for (int t = 0; t < 64; t++) tags_free.push_back(t);
    for (int n = 0; n < 600; n++) begin
      int t;
      int kind;
      pnf_opclass_e opclass;
      for (int t2 = 0; t2 < 64; t2++) begin
        if (cmds[t2].active && cmds[t2].final_seen && cycle > cmds[t2].final_cycle + 40) begin
          cmds[t2].active = 1'b0;
          tags_free.push_back(t2);
        end
      end
      if (tags_free.size() == 0) begin
        wait_cycles(5);
        continue;
      end
      t = tags_free.pop_front();
      kind = $urandom_range(0, 9);
      opclass = (kind < 5) ? CLS_READ : (kind < 8) ? CLS_PROGRAM : (kind < 9) ? CLS_ERASE : CLS_READ_ID;
      op_latency = $urandom_range(5, 40);
      if (pair_all) begin
        // every read, program and erase flagged, on two pages of four blocks, some reads retried, and
        // half of them followed at once by a command of the same kind and page on the other plane
        int ch;
        int ce;
        int lun;
        int block;
        int page;
        ch = $urandom_range(0, 1);
        ce = $urandom_range(0, 1);
        lun = $urandom_range(0, 1);
        block = $urandom_range(0, 3);
        page = $urandom_range(0, 1);
        retry_plan[t] = ($urandom_range(0, 5) == 0) ? $urandom_range(1, 2) : 0;
        enqueue(t, opclass, ch, ce, lun, block, page, opclass inside {CLS_READ, CLS_PROGRAM, CLS_ERASE});
        if ($urandom_range(0, 1) == 1 && tags_free.size() > 0 && opclass inside {CLS_READ, CLS_PROGRAM, CLS_ERASE}) begin
          t = tags_free.pop_front();
          retry_plan[t] = ($urandom_range(0, 5) == 0) ? $urandom_range(1, 2) : 0;
          enqueue(t, opclass, ch, ce, lun, block ^ 1, page, 1'b1);
        end
      end else begin
        enqueue(t, opclass, $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 2), 0,
                multi_plane && opclass == CLS_ERASE);
      end
      if ($urandom_range(0, 99) == 0) begin
        int c;
        c = $urandom_range(0, 1);
        cfg_ch_abort[c] <= 1'b1;
        @(posedge clk);
        cfg_ch_abort[c] <= 1'b0;
      end
      wait_cycles($urandom_range(0, 6));
    end
    wait_idle(50_000);
  endtask

  // commit and retire pipeline

  task automatic push_final(input int tag);
    final_q.push_back('{due: cycle, final_rec: '{ch: 3'd0, buf_id: cmds[tag].buf_id[0], tag: TAG_W'(tag),
                                                 retry_steps: '0, fail_map: '0, soft_done: 1'b0}});
  endtask

  task automatic wait_gone(input int tag, input int limit = 2000);
    int n;
    n = 0;
    while ((!cmds[tag].final_seen || dut.entry_valid[tag]) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) fail($sformatf("tag %0d never left the table", tag));
  endtask

  // commits on the two LUNs of a CE in consecutive picks, then on a channel's last buffer
  task automatic test_cr1_mate_commits();
    int first;
    for (int d = 0; d < 8; d++) begin
      enqueue(1, CLS_ERASE, 0, 3, 0, 4);
      wait_cycles(d);
      enqueue(2, CLS_READ_ID, 0, 3, 1, 0);
      wait_idle();
      check(cmds[2].dispatch_cycle > cmds[1].final_cycle || cmds[1].dispatch_cycle > cmds[2].final_cycle,
            $sformatf("offset %0d: read ID and erase of one CE overlapped", d));
      enqueue(3, CLS_READ_ID, 0, 3, 1, 0);
      wait_cycles(d);
      enqueue(4, CLS_ERASE, 0, 3, 0, 4);
      wait_idle();
      check(cmds[4].dispatch_cycle > cmds[3].final_cycle || cmds[3].dispatch_cycle > cmds[4].final_cycle,
            $sformatf("offset %0d: erase and read ID of one CE overlapped", d));
    end

    // one buffer stays with a read whose final is held back
    rrm_manual = 1'b1;
    enqueue(10, CLS_READ, 0, 0, 0, 1);
    wait_dispatch(10);
    for (int d = 0; d < 4; d++) begin
      enqueue(11, CLS_READ, 0, 1, 0, 2);
      wait_cycles(d);
      enqueue(12, CLS_READ, 0, 2, 0, 2);
      wait_cycles(80);
      check((cmds[11].dispatch_cycle > 0) != (cmds[12].dispatch_cycle > 0),
            $sformatf("offset %0d: not exactly one read took the last buffer", d));
      first = (cmds[11].dispatch_cycle > 0) ? 11 : 12;
      push_final(first);
      wait_dispatch(23 - first);
      wait_cycles(60);
      push_final(23 - first);
      wait_gone(11);
      wait_gone(12);
    end
    push_final(10);
    rrm_manual = 1'b0;
    wait_idle();
  endtask

  // the erase's terminal event lands in the clock that a suspend's commit is written
  int suspend_write_meets_end;

  always @(posedge clk) begin
    if (rst_n && dut.commit_valid_q && dut.commit_grant_q.action == pnf_sched_pkg::ACT_SUSPEND && dut.ev_seq_q
        && dut.ev_lun_q == dut.commit_lun_q && dut.ev_q.kind == EVT_DONE) begin
      suspend_write_meets_end++;
    end
  end

  task automatic test_cr2_suspend_write();
    enable_suspend(0);
    erase_latency = 100;
    for (int d = 0; d < 32; d++) begin
      enqueue(1, CLS_ERASE, 0, 0, 0, 1);
      wait_dispatch(1);
      wait_cycles(80 + d);
      enqueue(2, CLS_READ, 0, 0, 0, 5);
      wait_idle();
      check(retire_count[1] == d + 1, $sformatf("offset %0d: erase retired %0d times", d, retire_count[1] - d));
      check(retire_count[2] == d + 1, $sformatf("offset %0d: read retired %0d times", d, retire_count[2] - d));
      check(!dut.lun_q[0].park_valid && !dut.lun_q[0].own_valid, $sformatf("offset %0d: LUN left held", d));
      check(buf_owner[0][0] == -1 && buf_owner[0][1] == -1, $sformatf("offset %0d: buffer left owned", d));
    end
    check(suspend_write_meets_end > 0, "no erase ended in the clock of a suspend's write");
  endtask

  // a read's final, which releases its chain successor, lands in the clock that a program stage of
  // the same LUN is written
  int final_meets_stage;

  always @(posedge clk) begin
    if (rst_n && dut.commit_valid_q && dut.commit_grant_q.action == pnf_sched_pkg::ACT_STAGE && dut.ev_final_q
        && dut.ev_lun_q == dut.commit_lun_q) begin
      final_meets_stage++;
    end
  end

  task automatic test_cr2_final_write();
    rrm_manual = 1'b1;
    for (int d = 0; d < 16; d++) begin
      enqueue(1, CLS_READ, 0, 0, 0, 5);
      enqueue(2, CLS_READ, 0, 0, 0, 5);
      wait_dispatch(1);
      wait_cycles(op_latency + 10);
      enqueue(3, CLS_PROGRAM, 0, 0, 0, 9);
      wait_cycles(d);
      push_final(1);
      wait_dispatch(2);
      check(cmds[2].dispatch_cycle > cmds[1].final_cycle, $sformatf("offset %0d: successor ran before the final", d));
      wait_cycles(op_latency + 10);
      push_final(2);
      wait_idle();
      for (int t = 1; t <= 3; t++) begin
        check(retire_count[t] == d + 1, $sformatf("offset %0d: tag %0d retired %0d times", d, t, retire_count[t] - d));
      end
      check(count_ops(EP_PROGRAM, 3) == d + 1, $sformatf("offset %0d: program not run once", d));
    end
    rrm_manual = 1'b0;
    check(final_meets_stage > 0, "no final landed in the clock of a stage's write");
  endtask

  // offline with 40 queued while picks commit on the channel: every tag retires once
  task automatic test_cr3_offline_sweep();
    int posted[NUM_TAGS];
    for (int d = 0; d < 12; d++) begin
      int first_log;
      first_log = cmpl_log.size();
      for (int t = 0; t < 40; t++) begin
        pnf_opclass_e opclass;
        opclass = (t % 5 == 3) ? CLS_ERASE : ((t % 5 == 4) ? CLS_PROGRAM : CLS_READ);
        enqueue(t, opclass, 0, t % 8, (t / 8) % 2, t % 3);
        if (t == 20 + d) cfg_ch_offline[0] <= 1'b1;
      end
      wait_idle();
      cfg_ch_offline[0] <= 1'b0;
      for (int t = 0; t < 40; t++) posted[t] = 0;
      for (int i = first_log; i < cmpl_log.size(); i++) posted[cmpl_log[i].tag]++;
      for (int t = 0; t < 40; t++) begin
        check(retire_count[t] == d + 1, $sformatf("offset %0d: tag %0d retired %0d times", d, t, retire_count[t] - d));
        check(posted[t] <= 1, $sformatf("offset %0d: tag %0d completed %0d times", d, t, posted[t]));
      end
      wait_cycles(5);
    end
  endtask

  // commits between a pick and the sequencer's first fetch, with scopes and suspend entries that differ
  // between the banks
  task automatic test_cr5_epoch_between();
    int even;
    int ran_old;
    int waited_new;
    cfg_ch_entries[0][0][EP_READ_ID].target_scope = 1'b0;
    cfg_ch_entries[0][1][EP_READ_ID].target_scope = 1'b1;
    cfg_ch_entries[0][1][EP_SUSPEND] = '{valid: 1'b1, target_scope: 1'b0, pc: 6'd60};
    cfg_ch_entries[0][1][EP_RESUME] = '{valid: 1'b1, target_scope: 1'b0, pc: 6'd62};
    cfg_ch_entries[0][0][EP_SUSPEND].valid = 1'b0;
    cfg_ch_entries[0][0][EP_RESUME].valid = 1'b0;
    ran_old = 0;
    waited_new = 0;
    for (int d = 0; d < 10; d++) begin
      even = 2 * d;
      cfg_ch_epoch[0] <= 8'(even);
      wait_cycles(3);
      hold_lun[1] = 1'b1;
      enqueue(1, CLS_ERASE, 0, 0, 1, 3);
      wait_dispatch(1);
      seq_ready_force[0] = 1'b0;
      enqueue(2, CLS_READ_ID, 0, 0, 0, 0);
      wait_cycles(d);
      cfg_ch_epoch[0] <= 8'(even + 1);
      wait_cycles(20);
      seq_ready_force[0] = 1'b1;
      wait_cycles(60);
      if (cmds[2].dispatch_cycle > 0) begin
        ran_old++;
        check(cmds[2].epoch == even, $sformatf("offset %0d: read ID ran with epoch %0d while the mate erased", d,
                                               cmds[2].epoch));
        check(sched_cfg_bank_busy[0][0], $sformatf("offset %0d: read ID not counted on its bank", d));
      end else begin
        waited_new++;
      end
      release_lun(1);
      wait_idle();
    end
    check(ran_old > 0 && waited_new > 0, $sformatf("epoch moves gave %0d old-bank and %0d new-bank picks", ran_old,
                                                   waited_new));

    // an erase of the bank without a suspend entry is not suspended after the epoch moves
    erase_latency = 300;
    cfg_ch_epoch[0] <= 8'd40;
    wait_cycles(3);
    enqueue(3, CLS_ERASE, 0, 1, 0, 2);
    wait_dispatch(3);
    cfg_ch_epoch[0] <= 8'd41;
    wait_cycles(3);
    enqueue(4, CLS_READ, 0, 1, 0, 7);
    wait_idle();
    check(count_ops(EP_SUSPEND, 3) == 0, "erase suspended although its own bank has no suspend entry");
    check(cmds[4].dispatch_cycle > cmds[3].final_cycle, "read ran before the erase ended");

    // an erase of the bank with the suspend entry is suspended after the epoch moves away
    enqueue(5, CLS_ERASE, 0, 1, 0, 2);
    wait_dispatch(5);
    cfg_ch_epoch[0] <= 8'd42;
    wait_cycles(3);
    enqueue(6, CLS_READ, 0, 1, 0, 7);
    wait_idle();
    check(count_ops(EP_SUSPEND, 5) == 1, "erase not suspended with its own bank's entry");
    check(cmds[6].final_cycle < cmds[5].final_cycle, "read did not run inside the suspension");
  endtask

  // a pick cancelled by an event of its CE changes nothing and is picked again
  int cancelled_picks;
  int cancelled_tag = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cancelled_tag >= 0 && dut.commit_valid_q && int'(dut.commit_grant_q.tag) == cancelled_tag) begin
        fail($sformatf("cancelled pick of tag %0d was written", cancelled_tag));
      end
      cancelled_tag = -1;
      if (dut.p3_valid_q && dut.u_commit.commit_stale) begin
        cancelled_picks++;
        cancelled_tag = int'(dut.p3_tag_q);
      end
    end
  end

  task automatic test_cancelled_pick();
    for (int d = 0; d < 16; d++) begin
      enqueue(1, CLS_ERASE, 0, 0, 1, 2);
      wait_dispatch(1);
      wait_cycles(op_latency - 8 + d);
      enqueue(2, CLS_READ, 0, 0, 0, 3);
      wait_idle();
      check(retire_count[2] == d + 1 && count_ops(EP_READ, 2) == d + 1,
            $sformatf("offset %0d: read not dispatched and retired once", d));
    end
    check(cancelled_picks > 0, "no pick was cancelled");
  endtask

  // soft loops
  int soft_req_rise[NUM_CH][BUFS_PER_CH];
  int soft_req_fall[NUM_CH][BUFS_PER_CH];
  int soft_req_rises;
  bit soft_req_before[NUM_CH][BUFS_PER_CH];
  int abort_status[NUM_TAGS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int b = 0; b < BUFS_PER_CH; b++) begin
          if (sched_soft_req[c][b] && !soft_req_before[c][b]) begin
            soft_req_rise[c][b] = cycle;
            soft_req_rises++;
          end
          if (!sched_soft_req[c][b] && soft_req_before[c][b]) soft_req_fall[c][b] = cycle;
          soft_req_before[c][b] = sched_soft_req[c][b];
        end
      end
      if (seq_sched_evt_valid[0] && sched_seq_evt_ready[0] && seq_sched_evt[0].kind == EVT_RESET_ABORT) begin
        abort_status[seq_sched_evt[0].tag] = int'(seq_sched_evt[0].status);
      end
    end
  end

  function automatic int grant_cycle(input int tag);
    foreach (store_grants[i]) begin
      if (store_grants[i].tag == tag) return store_grants[i].cycle;
    end
    return -1;
  endfunction

  function automatic int last_op(input pnf_entry_e e, input int tag);
    int at;
    at = -1;
    foreach (op_log[i]) begin
      if (op_log[i].entry == e && op_log[i].tag == tag) at = op_log[i].cycle;
    end
    return at;
  endfunction

  // Retry steps 1 to retries, then soft steps 0 to soft_len, each once and in order on the read's epoch,
  // soft step 0 after the store's grant, then one restore and the final.
  task automatic check_soft_loop(input int tag, input int retries, input int soft_len, input int epoch);
    int retry_next;
    int soft_next;
    int last_step_at;
    int restore_at;
    retry_next = 1;
    soft_next = 0;
    last_step_at = -1;
    foreach (op_log[i]) begin
      if (op_log[i].tag != tag) continue;
      if (op_log[i].entry == EP_RETRY_READ) begin
        check(!op_log[i].withdraw, $sformatf("tag %0d withdrawn", tag));
        check(op_log[i].epoch == epoch, $sformatf("step of tag %0d on epoch %0d, read had %0d", tag,
                                                  op_log[i].epoch, epoch));
        if (op_log[i].soft_step) begin
          check(retry_next == retries + 1, $sformatf("soft step of tag %0d before its retry steps ended", tag));
          check(op_log[i].step == soft_next, $sformatf("soft step %0d of tag %0d sent as %0d", soft_next, tag,
                                                       op_log[i].step));
          if (soft_next == 0) begin
            check(grant_cycle(tag) >= 0 && op_log[i].cycle > grant_cycle(tag),
                  $sformatf("soft step 0 of tag %0d at %0d, store granted at %0d", tag, op_log[i].cycle,
                            grant_cycle(tag)));
          end
          soft_next++;
        end else begin
          check(op_log[i].step == retry_next, $sformatf("retry step %0d of tag %0d sent as %0d", retry_next, tag,
                                                        op_log[i].step));
          retry_next++;
        end
        last_step_at = op_log[i].cycle;
      end
    end
    check(retry_next == retries + 1 && soft_next == soft_len + 1,
          $sformatf("tag %0d ran %0d retry and %0d soft steps, expected %0d and %0d", tag, retry_next - 1, soft_next,
                    retries, soft_len + 1));
    restore_at = first_op(EP_RETRY_RESTORE, tag);
    check(count_ops(EP_RETRY_RESTORE, tag) == 1 && restore_at > last_step_at,
          $sformatf("tag %0d: %0d restores, the first before the last step", tag, count_ops(EP_RETRY_RESTORE, tag)));
    check(restore_epoch(tag) == epoch, $sformatf("restore of tag %0d on epoch %0d", tag, restore_epoch(tag)));
    check(cmds[tag].final_seen && retire_count[tag] == 1, $sformatf("tag %0d not final or retired twice", tag));
  endtask

  // two retry steps, then a soft loop of four strobes; the LUN's next read goes after the restore
  task automatic test_soft_after_retry();
    enable_retry(0, 1'b0);
    retry_plan[1] = 2;
    soft_plan[1] = 4;
    cfg_ch_epoch[0] <= 8'd2;
    enqueue(1, CLS_READ, 0, 0, 0, 4);
    wait_dispatch(1);
    enqueue(2, CLS_READ, 0, 0, 0, 9);
    wait_idle();
    check_soft_loop(1, 2, 4, 2);
    check(soft_req_rises == 1 && store_grants.size() == 1, "not one store request and one grant");
    check(soft_req_rise[0][cmds[1].buf_id] <= grant_cycle(1) && soft_req_fall[0][cmds[1].buf_id] > grant_cycle(1),
          "store request fell before its grant");
    check(soft_req_fall[0][cmds[1].buf_id] <= first_op(EP_RETRY_READ, 1, 0, grant_cycle(1)),
          "store request still up after soft step 0");
    check(cmds[2].dispatch_cycle > restore_end_cycle[1], "LUN took a read before the restore ended");
    check(store_owner_ch < 0 && sched_cfg_bank_busy[0] == 2'b00, "store or bank still held");
  endtask

  // RETRY_LEN 0: the soft loop follows the first read at once
  task automatic test_soft_no_retry();
    enable_retry(0, 1'b1);
    soft_plan[1] = 2;
    enqueue(1, CLS_READ, 0, 1, 1, 4);
    wait_idle();
    check_soft_loop(1, 0, 2, 0);
    check(store_grants.size() == 1, "store not granted once");
  endtask

  // soft step 0 waits for the store, and the request stays up meanwhile
  task automatic test_soft_grant_delayed();
    int released;
    enable_retry(0, 1'b0);
    retry_plan[1] = 1;
    soft_plan[1] = 1;
    store_block = 1'b1;
    enqueue(1, CLS_READ, 0, 0, 0, 4);
    wait_dispatch(1);
    while (!(|sched_soft_req[0])) @(posedge clk);
    wait_cycles(600);
    check(count_ops(EP_RETRY_READ, 1) == 1, "soft step 0 went without the store");
    check(sched_soft_req[0][cmds[1].buf_id] && !soft_sched_grant[0][cmds[1].buf_id], "store request not held");
    check(!cmds[1].final_seen, "read final while waiting for the store");
    released = cycle;
    store_block = 1'b0;
    wait_idle();
    check_soft_loop(1, 1, 1, 0);
    check(first_op(EP_RETRY_READ, 1, 0, released) - released < 30, "soft step 0 slow after the grant");
  endtask

  // reads of both LUNs of a CE fail at once with target-scope entries while a read of the other
  // channel owns the store
  task automatic test_soft_ce_mates_wait();
    int end_a;
    int end_b;
    int owner_lun;
    owner_lun = glun(1, 0, 0);
    enable_retry(0, 1'b1);
    enable_retry(1, 1'b0);
    soft_plan[10] = 2;
    enqueue(10, CLS_READ, 1, 0, 0, 7);
    while (!(soft_seen[10] == 1 && ctx[owner_lun].busy)) @(posedge clk);
    hold_lun[owner_lun] = 1'b1;
    retry_plan[1] = 1;
    soft_plan[1] = 2;
    retry_plan[2] = 1;
    soft_plan[2] = 1;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    enqueue(2, CLS_READ, 0, 0, 1, 3);
    wait_cycles(1500);
    check(!cmds[1].final_seen && !cmds[2].final_seen, "a read finished while the store was owned");
    check($countones(sched_soft_req[0]) == 1, "not exactly one store request of the CE");
    release_lun(owner_lun);
    wait_idle(40_000);
    check_soft_loop(10, 0, 2, 0);
    check_soft_loop(1, 1, 2, 0);
    check_soft_loop(2, 1, 1, 0);
    check(store_grants.size() == 3 && store_grants[0].tag == 10, "store not granted to the owner first");
    end_a = restore_end_cycle[1];
    end_b = restore_end_cycle[2];
    if (end_a < end_b) begin
      check(first_op(EP_RETRY_READ, 2) > end_a, "recoveries of one CE overlapped");
    end else begin
      check(first_op(EP_RETRY_READ, 1) > end_b, "recoveries of one CE overlapped");
    end
  endtask

  // both halves of a read pair go soft one after the other, each with its own store request, and
  // the LUN stays held until the second half's restore has ended
  task automatic test_soft_pair_both();
    int end_first;
    int end_second;
    enable_mp(0);
    enable_retry(0, 1'b0);
    retry_plan[2] = 1;
    soft_plan[2] = 1;
    soft_plan[3] = 2;
    hold_lun[0] = 1'b1;
    enqueue(1, CLS_ERASE, 0, 0, 0, 41);
    wait_dispatch(1);
    enqueue(2, CLS_READ, 0, 0, 0, 2, 5, 1'b1);
    enqueue(3, CLS_READ, 0, 0, 0, 3, 5, 1'b1);
    wait_cycles(20);
    release_lun(0);
    wait_dispatch(2);
    enqueue(7, CLS_READ, 0, 0, 0, 12);
    wait_idle(40_000);
    check(pair_ops == 1, "reads not paired");
    check_soft_loop(2, 1, 1, 0);
    check_soft_loop(3, 0, 2, 0);
    check(store_grants.size() == 2 && store_grants[0].buf_id != store_grants[1].buf_id,
          "halves did not make their own store requests");
    end_first = (restore_end_cycle[2] < restore_end_cycle[3]) ? restore_end_cycle[2] : restore_end_cycle[3];
    end_second = (restore_end_cycle[2] < restore_end_cycle[3]) ? restore_end_cycle[3] : restore_end_cycle[2];
    check(first_op(EP_RETRY_READ, (end_first == restore_end_cycle[2]) ? 3 : 2) > end_first,
          "loops of the two halves overlapped");
    check(cmds[7].dispatch_cycle > end_second, "LUN took a read before the second half's restore ended");
  endtask

  // a die reset reaches a read waiting for the store, after retry steps and without any; the
  // read is withdrawn ahead of the reset and owes a restore only in the first case
  task automatic test_soft_reset_waiting();
    int withdraw_at;
    enable_retry(0, 1'b0);
    enable_retry(1, 1'b0);
    store_block = 1'b1;
    retry_plan[1] = 2;
    soft_plan[1] = 2;
    enqueue(1, CLS_READ, 0, 0, 0, 4);
    while (!(|sched_soft_req[0])) @(posedge clk);
    wait_cycles(50);
    enqueue(2, CLS_RESET, 0, 0, 1, 0);
    enqueue(3, CLS_READ, 0, 0, 0, 8);
    wait_idle();
    check(withdraw_log.size() == 1 && withdraw_log[0].tag == 1 && !withdraw_log[0].timeout,
          "read 1 not withdrawn once for the reset");
    withdraw_at = withdraw_log[0].cycle;
    check(first_op(EP_RESET, 2) > withdraw_at, "reset went before the withdrawn step");
    check(abort_status[1] == int'(ST_ABORTED_BY_RESET), "read 1 not ABORTED_BY_RESET");
    check(count_ops(EP_RETRY_READ, 1) == 3 && count_ops(EP_RETRY_RESTORE, 1) == 1, "read 1: steps or restore");
    check(first_op(EP_RETRY_RESTORE, 1) > withdraw_at, "restore of read 1 before its withdrawn step");
    check(cmds[3].dispatch_cycle > restore_end_cycle[1], "next read before the restore");
    check(!(|sched_soft_req[0]) && store_withdrawn == 1 && store_grants.size() == 0, "request not withdrawn");

    soft_plan[4] = 1;
    enqueue(4, CLS_READ, 0, 0, 0, 5);
    while (!(|sched_soft_req[0])) @(posedge clk);
    wait_cycles(50);
    enqueue(5, CLS_RESET, 0, 0, 0, 0);
    wait_idle();
    check(withdraw_log.size() == 2 && withdraw_log[1].tag == 4, "read 4 not withdrawn");
    check(first_op(EP_RESET, 5) > withdraw_log[1].cycle, "reset went before the withdrawn step");
    check(abort_status[4] == int'(ST_ABORTED_BY_RESET), "read 4 not ABORTED_BY_RESET");
    check(count_ops(EP_RETRY_RESTORE, 4) == 0, "restore owed without a retry step");

    // soft recoveries after the withdrawals are served
    store_block = 1'b0;
    soft_plan[6] = 1;
    soft_plan[7] = 1;
    enqueue(6, CLS_READ, 1, 0, 0, 4);
    enqueue(7, CLS_READ, 0, 1, 0, 4);
    wait_idle();
    check_soft_loop(6, 0, 1, 0);
    check_soft_loop(7, 0, 1, 0);
  endtask

  // the CE mate's erase times out while a read waits for the store
  task automatic test_soft_timeout_waiting();
    enable_retry(0, 1'b0);
    store_block = 1'b1;
    erase_latency = 800;
    for (int phase = 0; phase < 2; phase++) begin
      int erase_tag;
      int read_tag;
      erase_tag = 1 + 2 * phase;
      read_tag = 2 + 2 * phase;
      retry_plan[read_tag] = 1 - phase;
      soft_plan[read_tag] = 1;
      timeout_lun[1] = 1'b1;
      enqueue(erase_tag, CLS_ERASE, 0, 0, 1, 6 + phase);
      wait_dispatch(erase_tag);
      enqueue(read_tag, CLS_READ, 0, 0, 0, 4 + phase);
      while (!(|sched_soft_req[0])) @(posedge clk);
      check(!cmds[erase_tag].final_seen, "erase ended before the read waited for the store");
      wait_idle();
      check(withdraw_log.size() == phase + 1 && withdraw_log[phase].tag == read_tag && withdraw_log[phase].timeout,
            $sformatf("read %0d not withdrawn for the timeout", read_tag));
      check(abort_status[read_tag] == int'(ST_TIMEOUT), $sformatf("read %0d not TIMEOUT", read_tag));
      check(first_op(EP_LUN_RESET, erase_tag) > withdraw_log[phase].cycle,
            "automatic reset went before the withdrawn step");
      check(count_ops(EP_RETRY_RESTORE, read_tag) == 1 - phase,
            $sformatf("read %0d: %0d restores", read_tag, count_ops(EP_RETRY_RESTORE, read_tag)));
      if (phase == 0) begin
        check(first_op(EP_RETRY_RESTORE, read_tag) > first_op(EP_LUN_RESET, erase_tag), "restore before the reset");
      end
    end
    check(store_grants.size() == 0 && !(|sched_soft_req), "request left after the withdrawals");
  endtask

  // a die reset stops soft step 2: the read ends, the restore of its epoch follows, the store is released
  task automatic test_soft_reset_in_step();
    enable_retry(0, 1'b0);
    retry_plan[1] = 1;
    soft_plan[1] = 4;
    cfg_ch_epoch[0] <= 8'd4;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    while (!(soft_seen[1] == 2 && ctx[0].busy)) @(posedge clk);
    hold_lun[0] = 1'b1;
    cfg_ch_epoch[0] <= 8'd5;
    enqueue(2, CLS_RESET, 0, 0, 1, 0);
    enqueue(3, CLS_READ, 0, 0, 0, 8);
    wait_dispatch(2);
    hold_lun[0] = 1'b0;
    wait_idle();
    check(reset_abort_seen[1] == 1 && abort_status[1] == int'(ST_ABORTED_BY_RESET), "soft step not stopped");
    check(soft_seen[1] == 2 && count_ops(EP_RETRY_READ, 1) == 4, "steps after the reset");
    check(withdraw_log.size() == 0, "a running step was withdrawn");
    check(first_op(EP_RETRY_RESTORE, 1) > cmds[2].final_cycle && restore_epoch(1) == 4,
          "no restore of the read's epoch after the reset");
    check(cmds[3].dispatch_cycle > restore_end_cycle[1] && cmds[3].epoch == 5, "next read before the restore");
    check(store_owner_ch < 0 && store_grants.size() == 1, "store not released");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy");
  endtask

  // a commit during soft step 2 changes nothing for the loop, and its bank stays busy until the restore ends
  task automatic test_soft_commit_step2();
    enable_retry(0, 1'b1);
    retry_plan[1] = 1;
    soft_plan[1] = 4;
    cfg_ch_epoch[0] <= 8'd4;
    enqueue(1, CLS_READ, 0, 0, 0, 3);
    while (!(soft_seen[1] == 2 && ctx[0].busy)) @(posedge clk);
    watch_bank0 = 1'b1;
    cfg_ch_epoch[0] <= 8'd5;
    enqueue(2, CLS_READ, 0, 0, 0, 8);
    for (int n = 0; n < 20_000 && restore_end_cycle[1] == 0; n++) @(posedge clk);
    watch_bank0 = 1'b0;
    wait_idle();
    check_soft_loop(1, 1, 4, 4);
    check(bank0_gaps == 0, $sformatf("bank 0 free for %0d clocks during the loop", bank0_gaps));
    check(cmds[2].dispatch_cycle > restore_end_cycle[1] && cmds[2].epoch == 5, "next read before the restore");
    check(sched_cfg_bank_busy[0] == 2'b00, "bank still busy after the restore");
  endtask

  // the CE mate's timeout lands at 40 offsets around the rise of a read's store request, with the store
  // free: every read ends once and the store is released, whether the read was withdrawn or granted
  task automatic test_soft_withdraw_race();
    int withdrawn;
    int granted;
    int both;
    enable_retry(0, 1'b0);
    withdrawn = 0;
    granted = 0;
    both = 0;
    for (int d = 0; d < 40; d++) begin
      int erase_tag;
      int read_tag;
      bit was_withdrawn;
      erase_tag = 2 * d + 1;
      read_tag = 2 * d + 2;
      soft_plan[read_tag] = 1;
      erase_latency = 20 + d;
      timeout_lun[1] = 1'b1;
      enqueue(erase_tag, CLS_ERASE, 0, 0, 1, 6);
      wait_dispatch(erase_tag);
      enqueue(read_tag, CLS_READ, 0, 0, 0, 4);
      wait_idle();
      was_withdrawn = 1'b0;
      foreach (withdraw_log[i]) if (withdraw_log[i].tag == read_tag) was_withdrawn = 1'b1;
      if (was_withdrawn) withdrawn++;
      if (grant_cycle(read_tag) >= 0) granted++;
      if (was_withdrawn && grant_cycle(read_tag) >= 0) both++;
      check(retire_count[read_tag] == 1 && retire_count[erase_tag] == 1,
            $sformatf("offset %0d: a command retired other than once", d));
      check(!was_withdrawn || count_ops(EP_RETRY_READ, read_tag) == 1,
            $sformatf("offset %0d: steps after the withdraw", d));
      check(count_ops(EP_LUN_RESET, erase_tag) == 1, $sformatf("offset %0d: no single automatic reset", d));
    end
    $display("withdrawn %0d, granted %0d, granted and withdrawn %0d", withdrawn, granted, both);
    check(withdrawn > 0 && granted > 0, "the offsets did not reach both outcomes");
    check(!(|sched_soft_req) && store_owner_ch < 0, "request or store left");
  endtask

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "dr1_back_to_back";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    reset_dut();
    case (name)
      "dr1_back_to_back": test_dr1_back_to_back();
      "dr1_retire_same_clock": test_dr1_retire_same_clock();
      "read_bypass": test_read_bypass();
      "no_bypass_same_block": test_no_bypass_same_block();
      "bypass_limit": test_bypass_limit();
      "target_scope_hold": test_target_scope_hold();
      "die_reset_at_once": test_die_reset_at_once();
      "abort_stale_link": test_abort_stale_link();
      "epoch_latched": test_epoch_latched();
      "timeout_reset_failed": test_timeout_reset_failed();
      "op_waits_assign": test_op_waits_assign();
      "final_before_dout": test_final_before_dout();
      "scope_failed_mate": test_scope_failed_mate();
      "staged_failed_lun": test_staged_failed_lun();
      "host_error": test_host_error();
      "dr5_suspend_cap": test_dr5_suspend_cap();
      "suspend_limit_third": test_suspend_limit_third();
      "dr6_suspend_finds_done": test_dr6_suspend_finds_done();
      "reset_while_parked": test_reset_while_parked();
      "retry_steps": test_retry_steps();
      "r1_parked_retry": test_r1_parked_retry();
      "r1_both_luns_fail": test_r1_both_luns_fail();
      "retry_mate_busy": test_retry_mate_busy();
      "r5_reset_in_retry": test_r5_reset_in_retry();
      "r6_epoch_scope": test_r6_epoch_scope();
      "sweep_offline_clear": test_sweep_offline_clear();
      "fair_pick": test_fair_pick();
      "suspend_next_buffer": test_suspend_next_buffer();
      "reads_beside_erase": test_reads_beside_erase();
      "reset_between_steps": test_reset_between_steps();
      "suspend_meets_end": test_suspend_meets_end();
      "mp_erase_pair": test_mp_erase_pair();
      "mp_pair_abort": test_mp_pair_abort();
      "mp_pair_timeout": test_mp_pair_timeout();
      "mp_pair_suspend": test_mp_pair_suspend();
      "random_mp": test_random(seed, 1'b1, 1'b1);
      "random_mp_all": begin
        enable_retry(0, 1'b0);
        enable_retry(1, 1'b0);
        test_random(seed, 1'b1, 1'b1, 1'b1);
        $display("pairs: %0d reads, %0d programs, %0d erases", pair_ops_of[EP_READ], pair_ops_of[EP_PROGRAM],
                 pair_ops_of[EP_ERASE]);
        check(pair_ops_of[EP_READ] + pair_ops_of[EP_PROGRAM] > 0, "no read or program pair formed");
      end
      "final_before_restore": test_final_before_restore();
      "restore_reset_commit": test_restore_reset_commit();
      "restore_after_timeout": test_restore_after_timeout();
      "restore_mate_suspend": test_restore_mate_suspend();
      "retry_lun_scope_suspend": test_retry_lun_scope_suspend();
      "retry_wait_suspend": test_retry_wait_suspend();
      "intake_during_restore": test_intake_during_restore();
      "pair_suspend_meets_end": test_pair_suspend_meets_end();
      "cr2_event_after_commit": test_cr2_event_after_commit();
      "assign_wait_long": test_assign_wait_long();
      "mp_read_pair": test_mp_read_pair();
      "mp_program_pair": test_mp_program_pair();
      "mp_pair_half_fails": test_mp_pair_half_fails();
      "mp_pair_staged_abort": test_mp_pair_staged_abort();
      "mp_pair_one_buffer": test_mp_pair_one_buffer();
      "cr1_mate_commits": test_cr1_mate_commits();
      "cr2_suspend_write": test_cr2_suspend_write();
      "cr2_final_write": test_cr2_final_write();
      "cr3_offline_sweep": test_cr3_offline_sweep();
      "cr5_epoch_between": test_cr5_epoch_between();
      "cancelled_pick": test_cancelled_pick();
      "soft_after_retry": test_soft_after_retry();
      "soft_no_retry": test_soft_no_retry();
      "soft_grant_delayed": test_soft_grant_delayed();
      "soft_ce_mates_wait": test_soft_ce_mates_wait();
      "soft_pair_both": test_soft_pair_both();
      "soft_reset_waiting": test_soft_reset_waiting();
      "soft_timeout_waiting": test_soft_timeout_waiting();
      "soft_reset_in_step": test_soft_reset_in_step();
      "soft_commit_step2": test_soft_commit_step2();
      "soft_withdraw_race": test_soft_withdraw_race();
      "random": test_random(seed, 1'b0);
      "random_suspend": test_random(seed, 1'b1);
      default: fail({"unknown test ", name});
    endcase
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors);
    $finish;
  end

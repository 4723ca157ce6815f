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

  // an enqueue in the clock its tail retires links to nothing and becomes a head
  int same_clock_hits;

  always @(posedge clk) begin
    if (rst_n && dut.enq_valid && dut.retire_valid
        && dut.u_table.tail_match[dut.retire_tag] && fe_sched_entry.block == 16'd7) begin
      same_clock_hits++;
    end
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
    check(same_clock_hits > 0, "no enqueue met the retire of its tail");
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
                                                 retry_steps: '0, fail_map: '0}});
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
                                                 retry_steps: '0, fail_map: '0}});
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

  // random traffic on few blocks, with aborts, on fixed seeds
  task automatic test_random(input int seed, input bit suspend);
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
      enqueue(t, opclass, $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 2));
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
      "r5_reset_in_retry": test_r5_reset_in_retry();
      "r6_epoch_scope": test_r6_epoch_scope();
      "random": test_random(seed, 1'b0);
      "random_suspend": test_random(seed, 1'b1);
      default: fail({"unknown test ", name});
    endcase
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors);
    $finish;
  end

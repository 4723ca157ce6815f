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

  // random traffic on few blocks, with aborts, on fixed seeds
  task automatic test_random(input int seed);
    int unsigned rng;
    int tags_free[$];
    rng = $urandom(seed);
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
      "random": test_random(seed);
      default: fail({"unknown test ", name});
    endcase
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors);
    $finish;
  end

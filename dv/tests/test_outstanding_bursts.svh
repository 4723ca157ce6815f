  localparam int unsigned OB_LATENCY = 300;
  localparam int unsigned OB_LIMIT = 32;

  // The AXI master keeps four slots for the ring interface, so the data mover alone holds at most
  // 28 bursts. Program staging on every channel asks for more than that under the latency.
  localparam int unsigned OB_DATA_MOVER_SLOTS = OB_LIMIT - 4;

  static function string outstanding_text();
    return $sformatf("peak %0d bursts outstanding (%0d reads, %0d writes at their own peaks), limit %0d",
                     tb_top.u_mem.peak_total, tb_top.u_mem.peak_reads, tb_top.u_mem.peak_writes, OB_LIMIT);
  endfunction

  // two programs per channel on separate CEs, staged one after the other, then their read-backs
  static task test_outstanding_bursts();
    pnf_expect programs[$];
    pnf_expect reads[$];
    pnf_expect e;
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    host_mem.quiet();
    bring_up();
    tb_top.u_mem.set_latency(OB_LATENCY, OB_LATENCY);
    tb_top.u_mem.clear_peaks();

    for (int ce = 0; ce < 2; ce++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        submit(make_desc(OPC_PROGRAM, ch, ce, 0, 10, 0, 9), e, null, ce, 1'b0);
        programs.push_back(e);
      end
    end
    doorbell();
    foreach (programs[i]) wait_done(programs[i], 200_000);
    $display("OUTSTANDING staging, %0d clocks of latency: %s", OB_LATENCY, outstanding_text());
    check(tb_top.u_mem.peak_total >= OB_DATA_MOVER_SLOTS,
          $sformatf("program staging under %0d clocks of latency reached a %s, expected at least %0d", OB_LATENCY,
                    outstanding_text(), OB_DATA_MOVER_SLOTS));

    for (int ce = 0; ce < 2; ce++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        submit(make_desc(OPC_READ, ch, ce, 0, 10, 0, 9), e, null, 0, 1'b0);
        reads.push_back(e);
      end
    end
    doorbell();
    foreach (reads[i]) wait_done(reads[i], 200_000);
    wait_quiet(100_000);
    tb_top.u_mem.set_latency(0, 0);
    $display("OUTSTANDING with read-backs: %s", outstanding_text());
    if (tb_top.u_mem.peak_total == OB_LIMIT) hit("outstanding_limit_reached");
    check_ring_idle();
  endtask

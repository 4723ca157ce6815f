  // program, read back, erase, read id and status on every channel

  static task test_stream_main_path();
    pnf_expect programs[$];
    pnf_expect e;
    hold_reset();
    set_nand_times(3000, 6000, 12_000);
    rdata_stall_pct = 10;
    cmpl_stall_pct = 10;
    bring_up();

    for (int ch = 0; ch < NUM_CH; ch++) begin
      submit(make_desc(OPC_READ_ID, ch, 1, 0), e);
      submit(make_desc(OPC_READ_STATUS, ch, 2, 1), e);
      submit(make_desc(OPC_ERASE, ch, 0, 0, 6), e);
      submit(make_desc(OPC_ERASE, ch, NUM_CE - 1, 1, 9), e);
    end
    wait_quiet();

    // every t level across the channels, scrambling on and off
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int p = 0; p < 3; p++) begin
        int unsigned t_level = 1 + (3 * ch + p) % T_LEVEL_MAX;
        submit(make_desc(OPC_PROGRAM, ch, 0, 0, 6, p, t_level, p[0]), e);
        submit(make_desc(OPC_PROGRAM, ch, NUM_CE - 1, 1, 9, p, t_level, !p[0]), e);
      end
    end
    wait_quiet();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int p = 2; p >= 0; p--) begin
        int unsigned t_level = 1 + (3 * ch + p) % T_LEVEL_MAX;
        submit(make_desc(OPC_READ, ch, 0, 0, 6, p, t_level, p[0]), e);
        submit(make_desc(OPC_READ, ch, NUM_CE - 1, 1, 9, p, t_level, !p[0]), e);
      end
    end
    wait_quiet();

    // erase then read: the page is erased, so the read may decode or not
    submit(make_desc(OPC_ERASE, 2, 0, 0, 6), e);
    submit(make_desc(OPC_READ, 2, 0, 0, 6, 0, 9), e);
    wait_quiet();
    check_tags_free();
  endtask

  // LUN 0 erasing, then program A to LUN 0 and program B to LUN 1 of the same CE
  static task test_stream_review();
    pnf_expect erase_entry;
    pnf_expect program_a;
    pnf_expect program_b;
    pnf_expect e;
    int unsigned index_a;
    int unsigned index_b;
    hold_reset();
    set_nand_times(3000, 6000, 60_000);
    wdata_gap_pct = 20;
    bring_up();

    submit(make_desc(OPC_ERASE, 1, 0, 0, 3), erase_entry);
    clocks(3000);
    submit(make_desc(OPC_PROGRAM, 1, 0, 0, 7, 0, 9), program_a);
    clocks(200);
    submit(make_desc(OPC_PROGRAM, 1, 0, 1, 7, 0, 9), program_b);
    wait_done(program_b);
    check(!erase_entry.completed, "program B completed while the erase on the CE mate still ran");
    wait_quiet();
    index_a = request_order.size();
    index_b = request_order.size();
    foreach (request_order[i]) begin
      if (request_order[i] == program_a.desc.cid) index_a = i;
      if (request_order[i] == program_b.desc.cid) index_b = i;
    end
    check(index_b < index_a, $sformatf("data request of program B (position %0d) before program A (position %0d)",
                                       index_b, index_a));
    check(erase_entry.completed_cycle < program_a.completed_cycle, "program A completed after the erase");
    check(program_b.completed_cycle < erase_entry.completed_cycle, "program B completed before the erase ended");

    submit(make_desc(OPC_READ, 1, 0, 0, 7, 0, 9), e);
    submit(make_desc(OPC_READ, 1, 0, 1, 7, 0, 9), e);
    wait_quiet();
    check_tags_free();
  endtask

  // random traffic with back-pressure on every stream
  static task test_stream_random();
    int unsigned commands;
    pnf_expect e;
    longint unsigned start;
    int unsigned held = 0;
    int unsigned most_waiting = 0;
    if (!$value$plusargs("COMMANDS=%d", commands)) commands = 240;
    hold_reset();
    set_nand_times(1500, 4000, 8000);
    cmd_gap_pct = 20;
    wdata_gap_pct = 25;
    rdata_stall_pct = 30;
    cmpl_stall_pct = 30;
    bring_up();

    // a few blocks per lun, so that commands meet on blocks and pages
    for (int unsigned i = 0; i < commands; i++) begin
      int unsigned ch = $urandom_range(NUM_CH - 1);
      int unsigned ce = $urandom_range(NUM_CE - 1);
      int unsigned lun = $urandom_range(1);
      int unsigned block = $urandom_range(3);
      int unsigned page = $urandom_range(2);
      // t and scrambling follow the block, so that a read matches its program
      int unsigned t_level = 1 + (2 * block + ch) % T_LEVEL_MAX;
      bit scramble = block[0];
      int unsigned pick = $urandom_range(99);
      if (pick < 45) submit(make_desc(OPC_PROGRAM, ch, ce, lun, block, page, t_level, scramble), e);
      else if (pick < 85) submit(make_desc(OPC_READ, ch, ce, lun, block, page, t_level, scramble), e);
      else if (pick < 93) submit(make_desc(OPC_ERASE, ch, ce, lun, block), e);
      else if (pick < 96) submit(make_desc(OPC_READ_ID, ch, ce, lun), e);
      else submit(make_desc(OPC_READ_STATUS, ch, ce, lun), e);
      while (outstanding > 200) clocks(32);
      clocks($urandom_range(40));
    end
    wait_quiet(3_000_000);
    check_tags_free();

    // status reads offered one per clock outrun the tag pool, so that two
    // descriptors wait inside the block while no tag is free
    cmd_gap_pct = 0;
    for (int unsigned i = 0; i < NUM_TAGS + 64; i++) begin
      submit(make_desc(OPC_READ_STATUS, i % NUM_CH, (i / NUM_CH) % NUM_CE, (i / (NUM_CH * NUM_CE)) % 2), e);
    end
    start = tb_stream_top.cycle;
    while ((cmd_queue.size() != 0 || tb_stream_top.s_cmd_tvalid) && tb_stream_top.cycle - start < 100_000) begin
      clocks(1);
      if (tb_stream_top.s_cmd_tvalid && !tb_stream_top.s_cmd_tready) held++;
      if (awaiting_tag.size() > most_waiting) most_waiting = awaiting_tag.size();
    end
    check(held != 0, "s_cmd_tready never went low in the status burst");
    check(most_waiting == 2, $sformatf("%0d descriptors of the status burst waited for a tag at once, expected 2",
                                       most_waiting));
    wait_quiet(400_000);
    check_tags_free();
  endtask

  // reset in mid-traffic, then a transfer on every port in the first clock after reset
  static task test_stream_reset();
    pnf_expect e;
    pnf_expect first_program;
    pnf_ref_page page;
    longint unsigned released;
    hold_reset();
    set_nand_times(1500, 4000, 8000);
    rdata_stall_pct = 20;
    cmpl_stall_pct = 20;
    wdata_gap_pct = 20;
    bring_up();

    // traffic cut by a reset
    for (int i = 0; i < 40; i++) begin
      int unsigned ch = i % NUM_CH;
      submit(make_desc(i % 3 == 0 ? OPC_READ : OPC_PROGRAM, ch, (i / NUM_CH) % NUM_CE, i[0], 2, i % 5, 9), e);
    end
    clocks(9000);
    note($sformatf("reset with %0d commands in flight and %0d pages requested", outstanding, request_order.size()));
    host_stop = 1'b1;
    tb_stream_top.rst_n <= 1'b0;
    clocks(30);
    host_reset_state();
    host_stop = 1'b0;

    // first clock after reset: a descriptor and the first page beat are offered at once
    page = new();
    page.randomize_contents();
    submit(make_desc(OPC_PROGRAM, 3, 1, 0, 12, 4, 9), first_program, page);
    early_cid = first_program.desc.cid;
    wdata_early = 1'b1;
    tb_stream_top.rst_n <= 1'b1;
    @(posedge tb_stream_top.clk);
    released = tb_stream_top.cycle;
    wait_init();
    wait_done(first_program);
    check(tb_stream_top.cycle > released, "first program completed");

    // the block carries traffic again
    for (int ch = 0; ch < NUM_CH; ch++) begin
      submit(make_desc(OPC_READ, 3, 1, 0, 12, 4, 9), e);
      submit(make_desc(OPC_PROGRAM, ch, 2, 1, 14, 0, 5), e);
    end
    wait_quiet();
    for (int ch = 0; ch < NUM_CH; ch++) submit(make_desc(OPC_READ, ch, 2, 1, 14, 0, 5), e);
    wait_quiet();
    check_tags_free();
  endtask

  // sustained reads, four luns per channel on separate CEs
  localparam int unsigned STP_LUNS = 4;
  localparam int unsigned STP_WARM = 3;
  localparam int unsigned STP_COUNT = 10;

  static task test_stream_throughput();
    pnf_expect e;
    int unsigned reads_done[NUM_CH];
    longint unsigned mark_cycle[NUM_CH][2];
    longint unsigned mark_beats[NUM_CH][2];
    real worst = 1.0;
    hold_reset();
    set_nand_times(4000, 2000, 5000);
    bring_up();

    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < STP_LUNS; ce++) submit(make_desc(OPC_PROGRAM, ch, ce, 0, 10, 0, 9), e);
    end
    wait_quiet();

    // two reads in flight per lun
    foreach (reads_done[ch]) reads_done[ch] = 0;
    // the inner wait covers only the channel threads, not the stream drivers
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            begin
              pnf_expect in_flight[$];
              for (int i = 0; i < 2 * STP_LUNS; i++) begin
                pnf_expect r;
                submit(make_desc(OPC_READ, channel, i % STP_LUNS, 0, 10, 0, 9), r);
                in_flight.push_back(r);
              end
              while (reads_done[channel] < STP_LUNS * (STP_WARM + STP_COUNT)) begin
                pnf_expect head = in_flight.pop_front();
                pnf_expect r;
                wait_done(head);
                reads_done[channel]++;
                if (reads_done[channel] == STP_LUNS * STP_WARM) begin
                  mark_cycle[channel][0] = tb_stream_top.cycle;
                  mark_beats[channel][0] = tb_stream_top.data_beats[channel];
                end
                if (reads_done[channel] == STP_LUNS * (STP_WARM + STP_COUNT)) begin
                  mark_cycle[channel][1] = tb_stream_top.cycle;
                  mark_beats[channel][1] = tb_stream_top.data_beats[channel];
                end
                submit(make_desc(OPC_READ, channel, head.desc.ce, 0, 10, 0, 9), r);
                in_flight.push_back(r);
              end
            end
          join_none
        end
        wait fork;
      end
    join
    wait_quiet();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real busy = real'(mark_beats[ch][1] - mark_beats[ch][0]) / real'(mark_cycle[ch][1] - mark_cycle[ch][0]);
      $display("THROUGHPUT stream channel %0d: data bus busy %0.1f%% over %0d clocks", ch, 100.0 * busy,
               mark_cycle[ch][1] - mark_cycle[ch][0]);
      if (busy < worst) worst = busy;
      check(busy >= 0.90, $sformatf("channel %0d data bus busy %0.1f%%, target 90%%", ch, 100.0 * busy));
    end
    $display("THROUGHPUT stream worst channel %0.1f%%", 100.0 * worst);
    check_tags_free();
  endtask

  localparam int unsigned SLT_LUNS = 4;
  localparam int unsigned SLT_WARM = 3;
  localparam int unsigned SLT_COUNT = 10;

  static longint unsigned stream_page_end [NUM_CH][SLT_LUNS][$];

  static task stream_watch_page_ends(int unsigned ch);
    int unsigned previous [SLT_LUNS];
    foreach (previous[ce]) previous[ce] = tb_stream_top.targets[ch][ce].lun[0].column_beat;
    forever begin
      @(posedge tb_stream_top.clk);
      for (int ce = 0; ce < SLT_LUNS; ce++) begin
        int unsigned beat = tb_stream_top.targets[ch][ce].lun[0].column_beat;
        if (beat == PAGE_BEATS && previous[ce] != PAGE_BEATS) stream_page_end[ch][ce].push_back(tb_stream_top.cycle);
        previous[ce] = beat;
      end
    end
  endtask

  // Two reads in flight per lun at the design load. The data bus is measured as in the BCH stream
  // throughput test, and the release tail is the time from a page's last data-out beat to its last
  // beat on the read data stream, for the pages whose data-out ended in the window.
  static task test_stream_ldpc_throughput();
    pnf_expect e;
    pnf_expect lun_reads [NUM_CH][SLT_LUNS][$];
    int unsigned reads_done [NUM_CH];
    longint unsigned mark_cycle [NUM_CH][2];
    longint unsigned mark_beats [NUM_CH][2];
    real worst = 1.0;
    longint unsigned worst_tail = 0;
    int unsigned uncorrectable = 0;
    hold_reset();
    set_nand_times(4000, 2000, 5000);
    bring_up();
    ldpc_require();

    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < SLT_LUNS; ce++) submit(make_desc(OPC_PROGRAM, ch, ce, 0, 10, 0, ECC_LDPC, ce % 2), e);
    end
    wait_quiet();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < SLT_LUNS; ce++) begin
        pnf_desc_t desc = make_desc(OPC_READ, ch, ce, 0, 10, 0, ECC_LDPC, ce % 2);
        ldpc_record_program(desc);
        inject_random_errors(desc, LDPC_DESIGN_ERRORS, 32'h5717_0000 + 16 * ch + ce);
      end
      fork
        automatic int unsigned channel = ch;
        stream_watch_page_ends(channel);
      join_none
    end

    foreach (reads_done[ch]) reads_done[ch] = 0;
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            begin
              pnf_expect in_flight[$];
              for (int i = 0; i < 2 * SLT_LUNS; i++) begin
                pnf_expect r;
                submit(make_desc(OPC_READ, channel, i % SLT_LUNS, 0, 10, 0, ECC_LDPC, (i % SLT_LUNS) % 2), r);
                in_flight.push_back(r);
                lun_reads[channel][i % SLT_LUNS].push_back(r);
              end
              while (reads_done[channel] < SLT_LUNS * (SLT_WARM + SLT_COUNT)) begin
                pnf_expect head = in_flight.pop_front();
                pnf_expect r;
                wait_done(head);
                reads_done[channel]++;
                if (reads_done[channel] == SLT_LUNS * SLT_WARM) begin
                  mark_cycle[channel][0] = tb_stream_top.cycle;
                  mark_beats[channel][0] = tb_stream_top.data_beats[channel];
                end
                if (reads_done[channel] == SLT_LUNS * (SLT_WARM + SLT_COUNT)) begin
                  mark_cycle[channel][1] = tb_stream_top.cycle;
                  mark_beats[channel][1] = tb_stream_top.data_beats[channel];
                end
                submit(make_desc(OPC_READ, channel, head.desc.ce, 0, 10, 0, ECC_LDPC, head.desc.ce % 2), r);
                in_flight.push_back(r);
                lun_reads[channel][head.desc.ce].push_back(r);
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
      longint unsigned tail_max = 0;
      longint unsigned tail_sum = 0;
      int unsigned tail_count = 0;
      for (int ce = 0; ce < SLT_LUNS; ce++) begin
        check(stream_page_end[ch][ce].size() == lun_reads[ch][ce].size(),
              $sformatf("ch %0d ce %0d: %0d page ends seen for %0d reads", ch, ce, stream_page_end[ch][ce].size(),
                        lun_reads[ch][ce].size()));
        foreach (lun_reads[ch][ce][i]) begin
          pnf_expect read = lun_reads[ch][ce][i];
          longint unsigned end_cycle;
          if (read.got_status == ST_UNCORRECTABLE) uncorrectable++;
          if (i >= stream_page_end[ch][ce].size() || !read_end_cycle.exists(read.desc.cid)) continue;
          end_cycle = stream_page_end[ch][ce][i];
          if (end_cycle < mark_cycle[ch][0] || end_cycle > mark_cycle[ch][1]) continue;
          if (read_end_cycle[read.desc.cid] <= end_cycle) begin
            fail($sformatf("ch %0d ce %0d read %0d: last read data beat at %0d, before its page end at %0d", ch, ce, i,
                           read_end_cycle[read.desc.cid], end_cycle));
            continue;
          end
          tail_sum += read_end_cycle[read.desc.cid] - end_cycle;
          tail_count++;
          if (read_end_cycle[read.desc.cid] - end_cycle > tail_max) tail_max = read_end_cycle[read.desc.cid] - end_cycle;
        end
      end
      check(tail_count != 0, $sformatf("ch %0d: no release tail measured in the window", ch));
      if (busy < worst) worst = busy;
      if (tail_max > worst_tail) worst_tail = tail_max;
      $display("THROUGHPUT stream ldpc channel %0d: data bus busy %0.1f%% over %0d clocks, release tail mean %0d max %0d clocks over %0d pages%s",
               ch, 100.0 * busy, mark_cycle[ch][1] - mark_cycle[ch][0], tail_count ? tail_sum / tail_count : 0,
               tail_max, tail_count, busy < 0.9 ? "  (below the 90% target)" : "");
    end
    $display("THROUGHPUT stream ldpc worst channel %0.1f%% (target 90%%), largest release tail %0d clocks (budget 1000), %0d reads UNCORRECTABLE",
             100.0 * worst, worst_tail, uncorrectable);
    check(worst >= 0.9, $sformatf("lowest channel data bus busy %0.1f%%, target 90%%", 100.0 * worst));
    check(worst_tail < 1000, $sformatf("largest release tail %0d clocks, budget 1000", worst_tail));
    check_tags_free();
  endtask

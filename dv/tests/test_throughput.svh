  localparam int unsigned TP_LUNS = 4;
  localparam int unsigned TP_READS = 6;
  localparam int unsigned TP_WINDOW_FIRST = 4;
  localparam int unsigned TP_WINDOW_LAST = 20;
  localparam int unsigned TP_IN_FLIGHT = 2;

  static longint unsigned page_end [NUM_CH][TP_LUNS][$];

  // time in memory-model clocks at which each lun's data-out reaches the end of the page
  static task watch_page_ends(int unsigned ch);
    int unsigned previous [TP_LUNS];
    foreach (previous[ce]) previous[ce] = tb_top.targets[ch][ce].lun[0].column_beat;
    forever begin
      @(posedge tb_top.clk);
      for (int ce = 0; ce < TP_LUNS; ce++) begin
        int unsigned beat = tb_top.targets[ch][ce].lun[0].column_beat;
        if (beat == PAGE_BEATS && previous[ce] != PAGE_BEATS) page_end[ch][ce].push_back(tb_top.u_mem.cycle);
        previous[ce] = beat;
      end
    end
  endtask

  static task test_throughput();
    pnf_expect e;
    pnf_expect reads [NUM_CH][TP_LUNS][$];
    longint unsigned window_cycle [NUM_CH][2];
    longint unsigned window_beats [NUM_CH][2];
    longint unsigned window_mem_cycle [NUM_CH][2];
    int unsigned done_count [NUM_CH];
    real worst_busy = 1.0;
    longint unsigned worst_tail = 0;

    hold_reset();
    set_nand_times(4000, 2000, 5000);
    host_mem.quiet();
    bring_up();

    // one programmed page per lun, four luns per channel on separate CEs
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          for (int ce = 0; ce < TP_LUNS; ce++) begin
            fork
              automatic int unsigned channel = ch;
              automatic int unsigned chip = ce;
              begin
                pnf_expect program_entry;
                submit(make_desc(OPC_PROGRAM, channel, chip, 0, 10, 0, 9), program_entry);
                wait_done(program_entry);
              end
            join_none
          end
        end
        wait fork;
      end
    join

    // sustained reads, a few in flight per lun
    for (int ch = 0; ch < NUM_CH; ch++) begin
      fork
        automatic int unsigned channel = ch;
        watch_page_ends(channel);
      join_none
      done_count[ch] = 0;
    end
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          for (int ce = 0; ce < TP_LUNS; ce++) begin
            fork
              automatic int unsigned channel = ch;
              automatic int unsigned chip = ce;
              for (int n = 0; n < TP_READS; n++) begin
                pnf_expect read;
                while (n >= TP_IN_FLIGHT && !reads[channel][chip][n - TP_IN_FLIGHT].completed) clocks(8);
                submit(make_desc(OPC_READ, channel, chip, 0, 10, 0, 9), read);
                host_mem.watch_time[read.desc.meta_ptr] = 0;
                reads[channel][chip].push_back(read);
              end
            join_none
          end
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            while (done_count[channel] < TP_WINDOW_LAST) begin
              int unsigned count = 0;
              @(posedge tb_top.clk);
              for (int ce = 0; ce < TP_LUNS; ce++) begin
                foreach (reads[channel][ce][i]) if (reads[channel][ce][i].completed) count++;
              end
              if (count >= TP_WINDOW_FIRST && done_count[channel] < TP_WINDOW_FIRST) begin
                window_cycle[channel][0] = tb_top.cycle;
                window_beats[channel][0] = tb_top.data_beats[channel];
                window_mem_cycle[channel][0] = tb_top.u_mem.cycle;
              end
              if (count >= TP_WINDOW_LAST) begin
                window_cycle[channel][1] = tb_top.cycle;
                window_beats[channel][1] = tb_top.data_beats[channel];
                window_mem_cycle[channel][1] = tb_top.u_mem.cycle;
              end
              done_count[channel] = count;
            end
          join_none
        end
        wait fork;
      end
    join
    wait_quiet(200_000);

    // figures over the pages whose data-out ended inside the window
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real busy = real'(window_beats[ch][1] - window_beats[ch][0]) / real'(window_cycle[ch][1] - window_cycle[ch][0]);
      longint unsigned tail_max = 0;
      longint unsigned tail_sum = 0;
      int unsigned tail_count = 0;
      for (int ce = 0; ce < TP_LUNS; ce++) begin
        check(page_end[ch][ce].size() == reads[ch][ce].size(),
              $sformatf("ch %0d ce %0d: %0d page ends seen for %0d reads", ch, ce, page_end[ch][ce].size(),
                        reads[ch][ce].size()));
        foreach (reads[ch][ce][i]) begin
          longint unsigned meta = reads[ch][ce][i].desc.meta_ptr;
          longint unsigned tail;
          if (i >= page_end[ch][ce].size()) continue;
          if (page_end[ch][ce][i] < window_mem_cycle[ch][0] || page_end[ch][ce][i] > window_mem_cycle[ch][1]) continue;
          if (host_mem.watch_time[meta] <= page_end[ch][ce][i]) begin
            fail($sformatf("ch %0d ce %0d read %0d: metadata written at %0d, before its page end at %0d", ch, ce, i,
                           host_mem.watch_time[meta], page_end[ch][ce][i]));
            continue;
          end
          tail = host_mem.watch_time[meta] - page_end[ch][ce][i];
          tail_sum += tail;
          tail_count++;
          if (tail > tail_max) tail_max = tail;
        end
      end
      check(tail_count != 0, $sformatf("ch %0d: no release tail measured in the window", ch));
      if (busy < worst_busy) worst_busy = busy;
      if (tail_max > worst_tail) worst_tail = tail_max;
      $display("THROUGHPUT channel %0d data bus busy %5.1f%% over %0d clocks, release tail mean %0d max %0d clocks over %0d pages%s",
               ch, 100.0 * busy, window_cycle[ch][1] - window_cycle[ch][0],
               tail_count ? tail_sum / tail_count : 0, tail_max, tail_count, busy < 0.9 ? "  (below the 90% target)" : "");
    end
    $display("THROUGHPUT lowest channel %5.1f%% (target 90%%), largest release tail %0d clocks (budget 1000)%s",
             100.0 * worst_busy, worst_tail, (worst_busy < 0.9 || worst_tail >= 1000) ? ", target missed" : ", target met");
    check(worst_busy >= 0.9, $sformatf("lowest channel data bus busy %5.1f%%, target 90%%", 100.0 * worst_busy));
    check(worst_tail < 1000, $sformatf("largest release tail %0d clocks, budget 1000", worst_tail));
  endtask

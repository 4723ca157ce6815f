  localparam int unsigned TL_LATENCY = 300;
  localparam int unsigned TL_STALL_PCT = 5;
  localparam int unsigned TL_READS = 6;
  localparam int unsigned TL_IN_FLIGHT = 3;
  localparam int unsigned TL_WINDOW_FIRST = 4;
  localparam int unsigned TL_WINDOW_LAST = 20;

  // sustained reads as in throughput, with a slow host memory
  static task test_throughput_latency();
    pnf_expect reads [NUM_CH][TP_LUNS][$];
    longint unsigned window_cycle [NUM_CH][2];
    longint unsigned window_beats [NUM_CH][2];
    longint unsigned window_mem_cycle [NUM_CH][2];
    int unsigned done_count [NUM_CH];
    int unsigned latency;
    int unsigned stall_pct;
    real worst_busy = 1.0;
    longint unsigned worst_tail = 0;

    if (!$value$plusargs("LATENCY=%d", latency)) latency = TL_LATENCY;
    if (!$value$plusargs("STALL_PCT=%d", stall_pct)) stall_pct = TL_STALL_PCT;
    hold_reset();
    set_nand_times(4000, 2000, 5000);
    host_mem.quiet();
    bring_up();

    // pages to read, programmed before the memory slows down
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

    host_mem.backpressure(stall_pct, 2, 2);
    tb_top.u_mem.set_latency(latency, latency);
    tb_top.u_mem.clear_peaks();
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
              for (int n = 0; n < TL_READS; n++) begin
                pnf_expect read;
                while (n >= TL_IN_FLIGHT && !reads[channel][chip][n - TL_IN_FLIGHT].completed) clocks(8);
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
            while (done_count[channel] < TL_WINDOW_LAST) begin
              int unsigned count = 0;
              @(posedge tb_top.clk);
              for (int ce = 0; ce < TP_LUNS; ce++) begin
                foreach (reads[channel][ce][i]) if (reads[channel][ce][i].completed) count++;
              end
              if (count >= TL_WINDOW_FIRST && done_count[channel] < TL_WINDOW_FIRST) begin
                window_cycle[channel][0] = tb_top.cycle;
                window_beats[channel][0] = tb_top.data_beats[channel];
                window_mem_cycle[channel][0] = tb_top.u_mem.cycle;
              end
              if (count >= TL_WINDOW_LAST) begin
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
    wait_quiet(400_000);
    $display("OUTSTANDING latency %0d clocks, sustained reads: %s", latency, outstanding_text());
    tb_top.u_mem.set_latency(0, 0);
    host_mem.quiet();

    // The tail runs to the write response of the metadata beat, so it holds one memory latency and
    // is printed only.
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real busy = real'(window_beats[ch][1] - window_beats[ch][0]) / real'(window_cycle[ch][1] - window_cycle[ch][0]);
      longint unsigned tail_max = 0;
      longint unsigned tail_sum = 0;
      int unsigned tail_count = 0;
      for (int ce = 0; ce < TP_LUNS; ce++) begin
        foreach (reads[ch][ce][i]) begin
          longint unsigned meta = reads[ch][ce][i].desc.meta_ptr;
          longint unsigned tail;
          if (i >= page_end[ch][ce].size()) continue;
          if (page_end[ch][ce][i] < window_mem_cycle[ch][0] || page_end[ch][ce][i] > window_mem_cycle[ch][1]) continue;
          if (host_mem.watch_time[meta] <= page_end[ch][ce][i]) continue;
          tail = host_mem.watch_time[meta] - page_end[ch][ce][i];
          tail_sum += tail;
          tail_count++;
          if (tail > tail_max) tail_max = tail;
        end
      end
      if (busy < worst_busy) worst_busy = busy;
      if (tail_max > worst_tail) worst_tail = tail_max;
      $display("THROUGHPUT latency %0d: channel %0d data bus busy %5.1f%% over %0d clocks, release tail mean %0d max %0d clocks over %0d pages%s",
               latency, ch, 100.0 * busy, window_cycle[ch][1] - window_cycle[ch][0],
               tail_count ? tail_sum / tail_count : 0, tail_max, tail_count, busy < 0.9 ? "  (below the 90% target)" : "");
    end
    $display("THROUGHPUT latency %0d clocks, %0d%% back-pressure: lowest channel %5.1f%% (target 90%%), largest tail %0d clocks%s",
             latency, stall_pct, 100.0 * worst_busy, worst_tail,
             worst_busy < 0.9 ? ", target missed" : ", target met");
    check(worst_busy >= 0.9, $sformatf("lowest channel data bus busy %5.1f%% with a host memory latency of %0d clocks, target 90%%",
                                       100.0 * worst_busy, latency));

    // Status reads finish close together while slow write responses hold four completion bursts
    // in flight, so entries pile up and bursts of every length start on either half of a beat.
    tb_top.u_mem.set_latency(0, 1000);
    for (int round = 0; round < 8; round++) begin
      pnf_expect status_reads[$];
      doorbell_holds++;
      for (int n = 0; n <= round % 4; n++) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          pnf_expect e;
          submit(make_desc(OPC_READ_STATUS, ch, n, 0), e);
          status_reads.push_back(e);
        end
      end
      doorbell_holds--;
      doorbell();
      foreach (status_reads[i]) wait_done(status_reads[i], 50_000);
    end
    tb_top.u_mem.set_latency(0, 0);
    check_ring_idle();
  endtask

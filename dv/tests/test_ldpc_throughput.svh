  localparam int unsigned LT_LUNS = 4;
  localparam int unsigned LT_READS = 6;
  localparam int unsigned LT_WINDOW_FIRST = 4;
  localparam int unsigned LT_WINDOW_LAST = 20;
  localparam int unsigned LT_IN_FLIGHT = 2;

  static real ldpc_busy [NUM_CH];
  static longint unsigned ldpc_tail [NUM_CH];
  static bit ldpc_window_open [NUM_CH];

  // one LDPC page per lun on four CEs of each channel, read at the design load
  static task ldpc_load_pages(bit [NUM_CH-1:0] channels);
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!channels[ch]) continue;
          for (int ce = 0; ce < LT_LUNS; ce++) begin
            fork
              automatic int unsigned channel = ch;
              automatic int unsigned chip = ce;
              begin
                pnf_expect program_entry;
                pnf_desc_t desc = make_desc(OPC_PROGRAM, channel, chip, 0, 10, 0, ECC_LDPC, chip % 2);
                ldpc_program(desc, program_entry);
                inject_random_errors(desc, LDPC_DESIGN_ERRORS, 32'h1D9C_0000 + 16 * channel + chip);
              end
            join_none
          end
        end
        wait fork;
      end
    join
  endtask

  // Sustained reads on the given channels, measured as the BCH throughput test measures them: the data
  // bus between the 4th and the 20th completion of each channel, and the release tail of every page
  // whose data-out ended in that window.
  static task ldpc_sustained(bit [NUM_CH-1:0] channels, string label);
    pnf_expect reads [NUM_CH][LT_LUNS][$];
    longint unsigned window_cycle [NUM_CH][2];
    longint unsigned window_beats [NUM_CH][2];
    longint unsigned window_mem_cycle [NUM_CH][2];
    int unsigned done_count [NUM_CH];
    real worst_busy = 1.0;
    longint unsigned worst_tail = 0;
    int unsigned uncorrectable = 0;

    for (int ch = 0; ch < NUM_CH; ch++) begin
      ldpc_window_open[ch] = 1'b0;
      if (!channels[ch]) continue;
      fork
        automatic int unsigned channel = ch;
        watch_page_ends(channel);
      join_none
      done_count[ch] = 0;
    end
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!channels[ch]) continue;
          for (int ce = 0; ce < LT_LUNS; ce++) begin
            fork
              automatic int unsigned channel = ch;
              automatic int unsigned chip = ce;
              for (int n = 0; n < LT_READS; n++) begin
                pnf_expect read;
                while (n >= LT_IN_FLIGHT && !reads[channel][chip][n - LT_IN_FLIGHT].completed) clocks(8);
                submit(make_desc(OPC_READ, channel, chip, 0, 10, 0, ECC_LDPC, chip % 2), read);
                host_mem.watch_time[read.desc.meta_ptr] = 0;
                reads[channel][chip].push_back(read);
              end
            join_none
          end
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!channels[ch]) continue;
          fork
            automatic int unsigned channel = ch;
            while (done_count[channel] < LT_WINDOW_LAST) begin
              int unsigned count = 0;
              @(posedge tb_top.clk);
              for (int ce = 0; ce < LT_LUNS; ce++) begin
                foreach (reads[channel][ce][i]) if (reads[channel][ce][i].completed) count++;
              end
              if (count >= LT_WINDOW_FIRST && done_count[channel] < LT_WINDOW_FIRST) begin
                window_cycle[channel][0] = tb_top.cycle;
                window_beats[channel][0] = tb_top.data_beats[channel];
                window_mem_cycle[channel][0] = tb_top.u_mem.cycle;
                ldpc_window_open[channel] = 1'b1;
              end
              if (count >= LT_WINDOW_LAST) begin
                window_cycle[channel][1] = tb_top.cycle;
                window_beats[channel][1] = tb_top.data_beats[channel];
                window_mem_cycle[channel][1] = tb_top.u_mem.cycle;
                ldpc_window_open[channel] = 1'b0;
              end
              done_count[channel] = count;
            end
          join_none
        end
        wait fork;
      end
    join
    wait_quiet(400_000);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      real busy;
      longint unsigned tail_max = 0;
      longint unsigned tail_sum = 0;
      int unsigned tail_count = 0;
      if (!channels[ch]) continue;
      busy = real'(window_beats[ch][1] - window_beats[ch][0]) / real'(window_cycle[ch][1] - window_cycle[ch][0]);
      for (int ce = 0; ce < LT_LUNS; ce++) begin
        check(page_end[ch][ce].size() == reads[ch][ce].size(),
              $sformatf("ch %0d ce %0d: %0d page ends seen for %0d reads", ch, ce, page_end[ch][ce].size(),
                        reads[ch][ce].size()));
        foreach (reads[ch][ce][i]) begin
          longint unsigned meta = reads[ch][ce][i].desc.meta_ptr;
          longint unsigned tail;
          if (reads[ch][ce][i].got_status == ST_UNCORRECTABLE) uncorrectable++;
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
      ldpc_busy[ch] = busy;
      ldpc_tail[ch] = tail_max;
      $display("THROUGHPUT %s channel %0d data bus busy %5.1f%% over %0d clocks, release tail mean %0d max %0d clocks over %0d pages%s",
               label, ch, 100.0 * busy, window_cycle[ch][1] - window_cycle[ch][0],
               tail_count ? tail_sum / tail_count : 0, tail_max, tail_count, busy < 0.9 ? "  (below the 90% target)" : "");
    end
    ldpc_job_figures(channels, label);
    $display("THROUGHPUT %s lowest channel %5.1f%% (target 90%%), largest release tail %0d clocks (budget 1000), %0d reads UNCORRECTABLE%s",
             label, 100.0 * worst_busy, worst_tail, uncorrectable,
             (worst_busy < 0.9 || worst_tail >= 1000) ? ", target missed" : ", target met");
    check(worst_busy >= 0.9, $sformatf("%s: lowest channel data bus busy %5.1f%%, target 90%%", label, 100.0 * worst_busy));
    check(worst_tail < 1000, $sformatf("%s: largest release tail %0d clocks, budget 1000", label, worst_tail));
  endtask

  // iteration counts and failures of the channels' first-pass jobs
  static function void ldpc_job_figures(bit [NUM_CH-1:0] channels, string label);
    int unsigned jobs = 0;
    int unsigned failed = 0;
    longint unsigned iterations = 0;
    int unsigned largest = 0;
    foreach (pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i]) begin
      pnf_ldpc_job_pkg::pnf_ldpc_job_record record = pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i];
      if (!channels[record.job.ch] || record.job.kind != LDPC_FIRST) continue;
      jobs++;
      iterations += record.result.iterations;
      if (record.result.fail) failed++;
      if (record.result.iterations > largest) largest = record.result.iterations;
    end
    $display("THROUGHPUT %s decoder jobs %0d, mean %0.2f iterations, largest %0d, %0d failed", label, jobs,
             jobs ? real'(iterations) / real'(jobs) : 0.0, largest, failed);
  endfunction

  static task test_ldpc_throughput();
    hold_reset();
    set_nand_times(4000, 2000, 5000);
    host_mem.quiet();
    bring_up();
    ldpc_require();
    ldpc_load_pages('1);
    ldpc_sustained('1, "ldpc");
  endtask

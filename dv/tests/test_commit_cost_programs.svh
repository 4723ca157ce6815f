  localparam int unsigned CP_PROGRAMS = 12;
  localparam int unsigned CP_IN_FLIGHT = 2;
  localparam int unsigned CP_WINDOW_FIRST = 4;
  localparam int unsigned CP_BLOCK = 40;
  localparam longint unsigned CP_T_PROG = 8000;

  static pnf_desc_t cp_last_desc [NUM_CH][CC_LUNS];

  // sustained programs on four LUNs of every channel, each to a page of its own; the rate is
  // pages completed per clock between completion CP_WINDOW_FIRST and the last four of the channel
  static task cost_program_run(int unsigned programs_per_lun, int unsigned first_page, bit with_commits,
                               output real rate [NUM_CH]);
    pnf_expect programs [NUM_CH][CC_LUNS][$];
    longint unsigned window_cycle [NUM_CH][2];
    int unsigned window_count [NUM_CH][2];
    int unsigned window_last = CC_LUNS * (programs_per_lun - 1);

    cc_windows_open = NUM_CH;
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          for (int ce = 0; ce < CC_LUNS; ce++) begin
            fork
              automatic int unsigned channel = ch;
              automatic int unsigned chip = ce;
              for (int n = 0; n < programs_per_lun; n++) begin
                pnf_expect program_entry;
                pnf_desc_t desc = make_desc(OPC_PROGRAM, channel, chip, 0, CP_BLOCK, first_page + n, 9);
                while (n >= CP_IN_FLIGHT && !programs[channel][chip][n - CP_IN_FLIGHT].completed) clocks(8);
                submit(desc, program_entry);
                programs[channel][chip].push_back(program_entry);
                cp_last_desc[channel][chip] = desc;
              end
            join_none
          end
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            begin
              int unsigned done_count = 0;
              while (done_count < window_last) begin
                int unsigned count = 0;
                @(posedge tb_top.clk);
                for (int ce = 0; ce < CC_LUNS; ce++) begin
                  foreach (programs[channel][ce][i]) if (programs[channel][ce][i].completed) count++;
                end
                if (count >= CP_WINDOW_FIRST && done_count < CP_WINDOW_FIRST) begin
                  window_cycle[channel][0] = tb_top.cycle;
                  window_count[channel][0] = count;
                end
                if (count >= window_last) begin
                  window_cycle[channel][1] = tb_top.cycle;
                  window_count[channel][1] = count;
                end
                done_count = count;
              end
              cc_windows_open--;
            end
          join_none
        end
        if (with_commits) begin
          fork
            cost_commit_loop();
          join_none
        end
        wait fork;
      end
    join
    wait_quiet(400_000);

    // MB/s at 320 MHz
    for (int ch = 0; ch < NUM_CH; ch++) begin
      rate[ch] = real'(window_count[ch][1] - window_count[ch][0]) * PAGE_DATA_BYTES * 320.0 /
                 real'(window_cycle[ch][1] - window_cycle[ch][0]);
    end
  endtask

  // program rate of the other seven channels with and without commits on one channel
  static task test_commit_cost_programs();
    real quiet_rate [NUM_CH];
    real commit_rate [NUM_CH];
    pnf_expect reads [$];
    real loss_sum = 0.0;
    real worst_loss = -1.0;
    int unsigned programs_per_lun;
    longint unsigned start = tb_top.cycle;

    if (!$value$plusargs("PROGRAMS=%d", programs_per_lun)) programs_per_lun = CP_PROGRAMS;
    stop_poller();
    hold_reset();
    set_nand_times(4000, CP_T_PROG, 5000);
    host_mem.quiet();
    bring_up();
    cc_commits = 0;
    cc_refusals = 0;

    cost_program_run(programs_per_lun, 0, 1'b0, quiet_rate);
    cost_program_run(programs_per_lun, programs_per_lun, 1'b1, commit_rate);
    check(cc_commits >= 3, $sformatf("only %0d commits landed in the measured window", cc_commits));
    if (cc_refusals != 0) hit("commit_refused_busy");

    // last page of every lun read back
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < CC_LUNS; ce++) begin
        pnf_expect read;
        pnf_desc_t desc = cp_last_desc[ch][ce];
        desc.opcode = OPC_READ;
        submit(desc, read);
        reads.push_back(read);
      end
    end
    foreach (reads[i]) wait_done(reads[i], 400_000);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      real loss = (quiet_rate[ch] - commit_rate[ch]) / quiet_rate[ch];
      $display("COMMIT_COST programs channel %0d %7.1f MB/s without commits, %7.1f MB/s with commits on channel %0d, loss %5.2f%%%s",
               ch, quiet_rate[ch], commit_rate[ch], CC_CH, 100.0 * loss, ch == CC_CH ? " (committing channel)" : "");
      if (ch == CC_CH) continue;
      loss_sum += loss;
      if (loss > worst_loss) worst_loss = loss;
      check(loss < CC_LOSS_LIMIT, $sformatf("channel %0d loses %5.2f%% of its program rate to commits on channel %0d",
                                            ch, 100.0 * loss, CC_CH));
    end
    $display("COMMIT_COST programs: %0d commits and %0d refused shadow writes on channel %0d, other channels mean loss %5.2f%%, largest %5.2f%% (target under 1%%), %0d programs per LUN, tPROG %0d clocks, %0d clocks",
             cc_commits, cc_refusals, CC_CH, 100.0 * loss_sum / (NUM_CH - 1), 100.0 * worst_loss, programs_per_lun,
             CP_T_PROG, tb_top.cycle - start);
    check_ring_idle();
  endtask

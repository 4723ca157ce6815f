  localparam int unsigned SCC_CH = 0;
  localparam int unsigned SCC_LUNS = 4;
  localparam int unsigned SCC_IN_FLIGHT = 2;
  localparam int unsigned SCC_WINDOW_FIRST = 4;
  localparam int unsigned SCC_COMMIT_GAP = 1500;
  localparam int unsigned SCC_BLOCK = 30;
  localparam real SCC_LOSS_LIMIT = 0.01;
  localparam int unsigned SCC_SEQ_WORDS = 19;
  localparam int unsigned SCC_RETRY_STEPS = 16;

  static int unsigned scc_windows_open;
  static int unsigned scc_commits;
  static int unsigned scc_refusals;

  // a copy of the active bank with the whole profile, the read, program and erase programs and the
  // offsets of one retry table rewritten, committed on one channel whenever its shadow bank is free
  static task scc_commit_loop();
    while (scc_windows_open != 0) begin
      logic [31:0] status;
      clocks(SCC_COMMIT_GAP);
      if (scc_windows_open == 0) break;
      reg_read(ch_reg(SCC_CH, CH_STATUS), status);
      if (status[CH_STATUS_SHADOW_BUSY]) begin
        // the bank can drain between the status read and the write, so OKAY is also right
        logic [1:0] resp;
        tb_stream_top.u_axil.write(shadow_reg(SCC_CH, phase_reg(CYC_CMD, 0)), 32'h3305, resp);
        if (resp == RESP_SLVERR) scc_refusals++;
        else check(resp == 2'b00, $sformatf("shadow write responded %0d", resp));
      end else begin
        pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
        profile.cyc[CYC_CMD][0].count = (scc_commits % 2 == 0) ? 5 : 4;
        copy_bank(SCC_CH);
        for (int cyc = 0; cyc < NUM_CYC_TYPES; cyc++) begin
          for (int ph = 0; ph < NUM_PHASES; ph++) begin
            reg_write(shadow_reg(SCC_CH, phase_reg(cyc, ph)), phase_value(profile, cyc, ph));
          end
        end
        for (int pc = 0; pc < SCC_SEQ_WORDS; pc++) reg_write(shadow_reg(SCC_CH, BANK_SEQ + 20'(4 * pc)), reset_mi(pc));
        for (int step = 1; step < SCC_RETRY_STEPS; step++) begin
          reg_write(shadow_reg(SCC_CH, BANK_RETRY + 20'(4 * step)), 32'(8'(scc_commits + step)));
        end
        channel_epoch[SCC_CH] = status[7:0];
        commit_profile(SCC_CH, profile);
        scc_commits++;
      end
    end
  endtask

  // one page per LUN, read by both runs
  static task scc_program();
    pnf_expect programs[$];
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < SCC_LUNS; ce++) begin
        pnf_expect e;
        submit(make_desc(OPC_PROGRAM, ch, ce, 0, SCC_BLOCK, 0, 9), e);
        programs.push_back(e);
      end
    end
    foreach (programs[i]) wait_done(programs[i]);
  endtask

  // sustained reads on four LUNs of every channel; busy is data beats per clock between completions
  // SCC_WINDOW_FIRST and the last four of each channel
  static task scc_run(int unsigned reads_per_lun, bit with_commits, output real busy[NUM_CH]);
    pnf_expect reads[NUM_CH][SCC_LUNS][$];
    longint unsigned window_cycle[NUM_CH][2];
    longint unsigned window_beats[NUM_CH][2];
    int unsigned window_last = SCC_LUNS * (reads_per_lun - 1);

    scc_windows_open = NUM_CH;
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          for (int ce = 0; ce < SCC_LUNS; ce++) begin
            fork
              automatic int unsigned channel = ch;
              automatic int unsigned chip = ce;
              for (int n = 0; n < reads_per_lun; n++) begin
                pnf_expect read;
                while (n >= SCC_IN_FLIGHT && !reads[channel][chip][n-SCC_IN_FLIGHT].completed) clocks(8);
                submit(make_desc(OPC_READ, channel, chip, 0, SCC_BLOCK, 0, 9), read);
                reads[channel][chip].push_back(read);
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
                @(posedge tb_stream_top.clk);
                for (int ce = 0; ce < SCC_LUNS; ce++) begin
                  foreach (reads[channel][ce][i]) if (reads[channel][ce][i].completed) count++;
                end
                if (count >= SCC_WINDOW_FIRST && done_count < SCC_WINDOW_FIRST) begin
                  window_cycle[channel][0] = tb_stream_top.cycle;
                  window_beats[channel][0] = tb_stream_top.data_beats[channel];
                end
                if (count >= window_last) begin
                  window_cycle[channel][1] = tb_stream_top.cycle;
                  window_beats[channel][1] = tb_stream_top.data_beats[channel];
                end
                done_count = count;
              end
              scc_windows_open--;
            end
          join_none
        end
        if (with_commits) begin
          fork
            scc_commit_loop();
          join_none
        end
        wait fork;
      end
    join
    wait_quiet(200_000);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      busy[ch] = real'(window_beats[ch][1] - window_beats[ch][0]) / real'(window_cycle[ch][1] - window_cycle[ch][0]);
    end
  endtask

  // data-bus busy of the other three channels with and without commits on one channel
  static task test_stream_commit_cost(int unsigned reads_per_lun = 3);
    real quiet_busy[NUM_CH];
    real commit_busy[NUM_CH];
    real loss_sum = 0.0;
    real worst_loss = -1.0;
    longint unsigned start;
    void'($value$plusargs("READS_PER_LUN=%d", reads_per_lun));
    hold_reset();
    set_nand_times(4000, 2000, 5000);
    bring_up();
    read_epochs();
    start = tb_stream_top.cycle;
    scc_commits = 0;
    scc_refusals = 0;
    scc_program();

    scc_run(reads_per_lun, 1'b0, quiet_busy);
    scc_run(reads_per_lun, 1'b1, commit_busy);
    check(scc_commits >= 3, $sformatf("only %0d commits landed in the measured window", scc_commits));
    if (scc_refusals != 0) hit("commit_refused_busy");

    for (int ch = 0; ch < NUM_CH; ch++) begin
      real loss = (quiet_busy[ch] - commit_busy[ch]) / quiet_busy[ch];
      $display("COMMIT_COST stream channel %0d data bus busy %6.2f%% without commits, %6.2f%% with commits on channel %0d, loss %5.2f%%%s",
               ch, 100.0 * quiet_busy[ch], 100.0 * commit_busy[ch], SCC_CH, 100.0 * loss,
               ch == SCC_CH ? " (committing channel)" : "");
      if (ch == SCC_CH) continue;
      loss_sum += loss;
      if (loss > worst_loss) worst_loss = loss;
      check(loss < SCC_LOSS_LIMIT, $sformatf("channel %0d loses %5.2f%% of its data-bus busy to commits on channel %0d",
                                             ch, 100.0 * loss, SCC_CH));
    end
    $display("COMMIT_COST stream %0d commits and %0d refused shadow writes on channel %0d, other channels mean loss %5.2f%%, largest %5.2f%% (target under 1%%), %0d reads per LUN, %0d clocks",
             scc_commits, scc_refusals, SCC_CH, 100.0 * loss_sum / (NUM_CH - 1), 100.0 * worst_loss, reads_per_lun,
             tb_stream_top.cycle - start);
    check_tags_free();
  endtask

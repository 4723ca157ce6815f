  localparam int unsigned SUSPEND_PC = 56;
  localparam int unsigned RESUME_PC = 61;
  localparam int unsigned SUSPEND_LATENCY_LIMIT = 600;
  localparam bit [7:0] SUSPEND_CMD = 8'h61;
  localparam bit [7:0] RESUME_CMD = 8'hD2;

  typedef struct {
    longint unsigned at;
    int unsigned     row;
    int unsigned     suspension;
  } read_start_t;

  // what one nand lun did, sampled every clock in model time
  class lun_watch;
    int unsigned     ch;
    int unsigned     ce;
    int unsigned     lun;
    read_start_t     reads[$];
    longint unsigned op_ends[$];
    longint unsigned parked_from[$];
    longint unsigned parked_to[$];
    bit              mate_busy_at_ready[$];
    bit              rb_ready_before_read[$];
    int unsigned     suspensions;
    bit              stop;
  endclass

  typedef struct {
    longint unsigned at;
    int unsigned     ce;
    pnf_cyc_type_e   kind;
    bit [7:0]        value;
  } bus_cycle_t;

  // bus cycles of one channel, data cycles merged into one entry per run on a CE
  class bus_log;
    int unsigned ch;
    bus_cycle_t  cycles[$];
    bit          stop;
  endclass

  static int unsigned latency_rounds [string];
  static longint unsigned latency_worst [string];
  static string latency_worst_where [string];

  // per-channel handles into the phy models

  static function longint unsigned model_now(int unsigned ch);
    case (ch)
      0: return tb_top.g_ch[0].u_phy.now;
      1: return tb_top.g_ch[1].u_phy.now;
      2: return tb_top.g_ch[2].u_phy.now;
      3: return tb_top.g_ch[3].u_phy.now;
      4: return tb_top.g_ch[4].u_phy.now;
      5: return tb_top.g_ch[5].u_phy.now;
      6: return tb_top.g_ch[6].u_phy.now;
      default: return tb_top.g_ch[7].u_phy.now;
    endcase
  endfunction

  static function void phy_profile(int unsigned ch, int unsigned epoch, pnf_profile_t profile);
    case (ch)
      0: tb_top.g_ch[0].u_phy.set_profile(epoch, profile);
      1: tb_top.g_ch[1].u_phy.set_profile(epoch, profile);
      2: tb_top.g_ch[2].u_phy.set_profile(epoch, profile);
      3: tb_top.g_ch[3].u_phy.set_profile(epoch, profile);
      4: tb_top.g_ch[4].u_phy.set_profile(epoch, profile);
      5: tb_top.g_ch[5].u_phy.set_profile(epoch, profile);
      6: tb_top.g_ch[6].u_phy.set_profile(epoch, profile);
      default: tb_top.g_ch[7].u_phy.set_profile(epoch, profile);
    endcase
  endfunction

  // configuration

  // suspend: 61h, row, wait, one 78h status read recorded; resume: D2h, row
  static function logic [31:0] suspend_mi(int unsigned index);
    case (index)
      0: return pnf_seq_default_pkg::mi_cmd(SUSPEND_CMD);
      1: return pnf_seq_default_pkg::mi_addr(ADDR_ROW, 8'h00);
      2: return pnf_seq_default_pkg::mi_wait(TO_SUSPEND);
      3: return pnf_seq_default_pkg::mi_poll(1'b1, 1'b0, 1'b1);
      4: return pnf_seq_default_pkg::mi_end();
      5: return pnf_seq_default_pkg::mi_cmd(RESUME_CMD);
      6: return pnf_seq_default_pkg::mi_addr(ADDR_ROW, 8'h00);
      default: return pnf_seq_default_pkg::mi_end();
    endcase
  endfunction

  // The programs go into the shadow bank, which is committed, and then into the other bank as
  // well, so that every later epoch of the channel has them.
  static task load_suspend_programs(int unsigned ch);
    logic [31:0] status;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 8; i++) reg_write(shadow_reg(ch, BANK_SEQ + 4 * (SUSPEND_PC + i)), suspend_mi(i));
      reg_write(shadow_reg(ch, BANK_ENTRY + 4 * EP_SUSPEND), 32'h8000_0000 | SUSPEND_PC);
      reg_write(shadow_reg(ch, BANK_ENTRY + 4 * EP_RESUME), 32'h8000_0000 | RESUME_PC);
      if (pass == 0) begin
        reg_read(ch_reg(ch, CH_STATUS), status);
        phy_profile(ch, 8'(status[7:0] + 1), pnf_seq_default_pkg::default_profile());
        reg_write(ch_reg(ch, CH_COMMIT), 1);
      end
    end
    reg_expect(active_reg(ch, BANK_ENTRY + 4 * EP_SUSPEND), 32'h8000_0000 | SUSPEND_PC, '1, "active EP_SUSPEND");
    reg_expect(active_reg(ch, BANK_ENTRY + 4 * EP_RESUME), 32'h8000_0000 | RESUME_PC, '1, "active EP_RESUME");
  endtask

  // copy the active bank, write the profile fields into the shadow bank and commit it
  static task commit_profile(int unsigned ch, pnf_profile_t profile);
    logic [31:0] status;
    reg_write(ch_reg(ch, CH_COPY), 1);
    for (int cyc = 0; cyc < 5; cyc++) begin
      for (int ph = 0; ph < NUM_PHASES; ph++) begin
        reg_write(shadow_reg(ch, phase_reg(cyc, ph)), {18'd0, profile.cyc[cyc][ph].vec, profile.cyc[cyc][ph].count});
      end
    end
    reg_write(shadow_reg(ch, BANK_T_WB), profile.t_wb);
    reg_write(shadow_reg(ch, BANK_T_WHR), profile.t_whr);
    reg_write(shadow_reg(ch, BANK_T_ADL), profile.t_adl);
    reg_write(shadow_reg(ch, BANK_T_CCS), profile.t_ccs);
    reg_write(shadow_reg(ch, BANK_T_RR), profile.t_rr);
    reg_write(shadow_reg(ch, BANK_POLL), profile.poll_interval);
    reg_write(shadow_reg(ch, BANK_ADDR_FORMAT), {19'd0, profile.block_bits, 4'd0, profile.page_bits});
    reg_write(shadow_reg(ch, BANK_SUSP_BIT), profile.susp_bit);
    for (int c = 0; c < NUM_TO_CLASSES; c++) reg_write(shadow_reg(ch, BANK_TIMEOUT + 4 * c), profile.timeout[c]);
    reg_read(ch_reg(ch, CH_STATUS), status);
    phy_profile(ch, 8'(status[7:0] + 1), profile);
    reg_write(ch_reg(ch, CH_COMMIT), 1);
    reg_expect(ch_reg(ch, CH_STATUS), 8'(status[7:0] + 1), 32'hFF, "CH_STATUS.EPOCH after a commit");
  endtask

  static function pnf_phase_t phase_of(bit [5:0] vector, int unsigned count);
    pnf_phase_t p;
    p.vec = vector;
    p.count = 8'(count);
    return p;
  endfunction

  // longer command, address and status phases and a two-clock data cycle
  static function pnf_profile_t slow_profile();
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    profile.cyc[CYC_CMD][0] = phase_of(6'b110011, 5);
    profile.cyc[CYC_CMD][1] = phase_of(6'b111011, 4);
    profile.cyc[CYC_CMD][2] = phase_of(6'b011001, 1);
    profile.cyc[CYC_ADDR][0] = phase_of(6'b110101, 5);
    profile.cyc[CYC_ADDR][1] = phase_of(6'b111101, 4);
    profile.cyc[CYC_DIN][0] = phase_of(6'b111001, 2);
    profile.cyc[CYC_DOUT][0] = phase_of(6'b001001, 1);
    profile.cyc[CYC_DOUT][1] = phase_of(6'b011001, 1);
    profile.cyc[CYC_STAT][0] = phase_of(6'b001001, 6);
    profile.cyc[CYC_STAT][1] = phase_of(6'b011001, 2);
    profile.t_whr = 16'd30;
    profile.t_adl = 16'd30;
    profile.poll_interval = 16'd200;
    return profile;
  endfunction

  static task set_lun_limits(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned limit,
                                int unsigned per_suspend, int unsigned bypass = 4);
    reg_write(lun_reg(ch, ce, lun, LUN_LIMITS), (bypass << 8) | (per_suspend << 4) | limit);
  endtask

  // monitors

  static task watch_lun(lun_watch w);
    pnf_nand_lun die = tb_top.targets[w.ch][w.ce].lun[w.lun];
    pnf_nand_lun mate = tb_top.targets[w.ch][w.ce].lun[1 - w.lun];
    longint unsigned last_read = die.read_started_at;
    longint unsigned ends = die.ops_done[KIND_ERASE] + die.ops_done[KIND_PROGRAM];
    longint unsigned readies = die.ops_done[KIND_SUSPEND];
    bit was_suspended = die.suspended;
    bit watching_rb = 1'b0;
    while (!w.stop) begin
      @(posedge tb_top.clk);
      if (die.suspended != was_suspended) begin
        if (die.suspended) begin
          w.suspensions++;
          w.parked_from.push_back(model_now(w.ch));
        end else begin
          w.parked_to.push_back(model_now(w.ch));
        end
        was_suspended = die.suspended;
      end
      if (die.ops_done[KIND_SUSPEND] != readies) begin
        readies = die.ops_done[KIND_SUSPEND];
        w.mate_busy_at_ready.push_back(mate.kind != KIND_IDLE);
        w.rb_ready_before_read.push_back(1'b0);
        watching_rb = 1'b1;
      end
      if (die.read_started_at != last_read) begin
        last_read = die.read_started_at;
        w.reads.push_back('{at: last_read, row: die.read_started_row,
                           suspension: die.suspended ? w.suspensions : 0});
        watching_rb = 1'b0;
      end
      // A busy time that the CE mate starts inside its t_wb gap is not on R/B# yet, so R/B# can show the
      // end of the suspension and the ready poll is not needed.
      if (watching_rb && tb_top.phy_rb_n[w.ch][w.ce]) w.rb_ready_before_read[$] = 1'b1;
      if (die.ops_done[KIND_ERASE] + die.ops_done[KIND_PROGRAM] != ends) begin
        ends = die.ops_done[KIND_ERASE] + die.ops_done[KIND_PROGRAM];
        w.op_ends.push_back(model_now(w.ch));
      end
    end
  endtask

  static task start_watch(int unsigned ch, int unsigned ce, int unsigned lun, output lun_watch w);
    lun_watch watch = new();
    watch.ch = ch;
    watch.ce = ce;
    watch.lun = lun;
    w = watch;
    fork
      watch_lun(watch);
    join_none
  endtask

  static task watch_bus(bus_log log);
    while (!log.stop) begin
      @(posedge tb_top.clk);
      if (tb_top.phy_phase_start[log.ch] && tb_top.phy_phase[log.ch] == 0 && tb_top.phy_cyc_type[log.ch] != CYC_IDLE) begin
        bus_cycle_t c;
        c.at = model_now(log.ch);
        c.kind = tb_top.phy_cyc_type[log.ch];
        c.value = tb_top.phy_dq_out[log.ch][7:0];
        c.ce = 0;
        for (int ce = 0; ce < NUM_CE; ce++) if (!tb_top.phy_ce_n[log.ch][ce]) c.ce = ce;
        if (c.kind inside {CYC_DIN, CYC_DOUT} && log.cycles.size() != 0 && log.cycles[$].kind == c.kind
            && log.cycles[$].ce == c.ce) begin
          continue;
        end
        log.cycles.push_back(c);
      end
    end
  endtask

  static task wait_kind(int unsigned ch, int unsigned ce, int unsigned lun, busy_kind_e kind,
                           int unsigned limit = 100_000);
    longint unsigned start = tb_top.cycle;
    while (tb_top.targets[ch][ce].lun[lun].kind != kind && tb_top.cycle - start < limit) clocks(1);
    if (tb_top.targets[ch][ce].lun[lun].kind != kind) begin
      fail($sformatf("ch %0d ce %0d lun %0d never became busy with %s", ch, ce, lun, kind.name()));
      give_up();
    end
  endtask

  static task program_known(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block,
                               int unsigned page);
    pnf_expect e;
    submit(make_desc(OPC_PROGRAM, ch, ce, lun, block, page, 9), e);
    wait_done(e);
  endtask

  // checks

  static function void check_reads(lun_watch w, pnf_ref_suspend_plan plan, bit one_at_a_time,
                                      int unsigned expected_reads, string what);
    check(w.reads.size() == expected_reads,
          $sformatf("%s: %0d reads reached the lun, expected %0d", what, w.reads.size(), expected_reads));
    check(w.op_ends.size() == 1, $sformatf("%s: the op ended %0d times, expected once", what, w.op_ends.size()));
    if (w.op_ends.size() == 0) return;
    foreach (w.reads[i]) begin
      int unsigned want = plan.place(i, one_at_a_time);
      check(w.reads[i].suspension == want,
            $sformatf("%s: read %0d (row %06h) ran in suspension %0d, expected %0d", what, i, w.reads[i].row,
                      w.reads[i].suspension, want));
      if (want == 0) begin
        check(w.reads[i].at > w.op_ends[0],
              $sformatf("%s: read %0d issued 00h at %0d, before the op ended at %0d", what, i, w.reads[i].at,
                        w.op_ends[0]));
      end else begin
        check(w.reads[i].at < w.op_ends[0],
              $sformatf("%s: read %0d issued 00h at %0d, after the op ended at %0d", what, i, w.reads[i].at,
                        w.op_ends[0]));
      end
    end
  endfunction

  static function void check_resumes(lun_watch w, int unsigned suspensions, string what);
    pnf_nand_lun die = tb_top.targets[w.ch][w.ce].lun[w.lun];
    check(w.suspensions == suspensions,
          $sformatf("%s: %0d suspensions took effect, expected %0d", what, w.suspensions, suspensions));
    check(die.resume_commands == suspensions,
          $sformatf("%s: %0d resume commands, expected %0d", what, die.resume_commands, suspensions));
  endfunction

  static function int find_cycle(bus_log log, int from, pnf_cyc_type_e kind, int unsigned ce, bit [7:0] value,
                                    longint unsigned after);
    for (int i = from; i < log.cycles.size(); i++) begin
      bus_cycle_t c = log.cycles[i];
      if (c.kind == kind && c.ce == ce && c.value == value && c.at >= after) return i;
    end
    return -1;
  endfunction

  static function bit is_cycle(bus_log log, int index, pnf_cyc_type_e kind, int unsigned ce);
    return index >= 0 && index < log.cycles.size() && log.cycles[index].kind == kind && log.cycles[index].ce == ce;
  endfunction

  // a 78h status read of lun that ends just before index
  static function bit status_read_before(bus_log log, int index, int unsigned ce, int unsigned lun);
    if (!is_cycle(log, index - 1, CYC_STAT, ce)) return 1'b0;
    for (int a = 2; a <= 4; a++) if (!is_cycle(log, index - a, CYC_ADDR, ce)) return 1'b0;
    if (!is_cycle(log, index - 5, CYC_CMD, ce) || log.cycles[index - 5].value != 8'h78) return 1'b0;
    return log.cycles[index - 2].value[4] == lun[0];
  endfunction

  // The ready poll (when R/B# cannot tell), the confirming status read and the read's 00h, address
  // and 30h must follow each other on the bus with no cycle of another operation between them.
  static function void check_hold(bus_log log, int unsigned ce, int unsigned lun, longint unsigned ready_at,
                                     bit mate_busy, string what, output bit polled);
    int start = find_cycle(log, 0, CYC_CMD, ce, 8'h00, ready_at);
    polled = 1'b0;
    if (start < 0) begin
      fail($sformatf("%s: no 00h on ce %0d after the suspend busy ended", what, ce));
      return;
    end
    check(status_read_before(log, start, ce, lun),
          $sformatf("%s: the read's 00h does not follow the confirming 78h status read at once", what));
    for (int a = 1; a <= 5; a++) check(is_cycle(log, start + a, CYC_ADDR, ce), $sformatf("%s: address cycle %0d of the read", what, a));
    check(is_cycle(log, start + 6, CYC_CMD, ce) && log.cycles[start + 6].value == 8'h30,
          $sformatf("%s: 30h does not follow the read's address", what));
    polled = status_read_before(log, start - 5, ce, lun);
    if (mate_busy) check(polled, $sformatf("%s: with the ce mate busy, the ready poll does not precede the confirming status read at once", what));
  endfunction

  // scenarios

  // erase suspended for one read, then for two reads queued together
  static task suspend_erase_basic(int unsigned ch);
    pnf_expect erase_entry;
    pnf_expect reads[$];
    pnf_expect e;
    lun_watch w;
    string what = $sformatf("ch %0d erase suspension", ch);
    program_known(ch, 0, 0, 10, 0);
    program_known(ch, 0, 0, 11, 0);
    program_known(ch, 0, 0, 20, 0);
    tb_top.phy_times[ch].t_bers = 30_000;
    start_watch(ch, 0, 0, w);

    submit(make_desc(OPC_ERASE, ch, 0, 0, 20), erase_entry);
    wait_kind(ch, 0, 0, KIND_ERASE);
    clocks(2000);
    submit(make_desc(OPC_READ, ch, 0, 0, 10, 0, 9), e);
    wait_done(e);
    // two blocks, so that neither read waits in a chain for the other
    submit(make_desc(OPC_READ, ch, 0, 0, 11, 0, 9), e, null, 0, 1'b0);
    reads.push_back(e);
    submit(make_desc(OPC_READ, ch, 0, 0, 10, 0, 9), e);
    reads.push_back(e);
    foreach (reads[i]) wait_done(reads[i]);
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;

    check(w.reads.size() == 3 && w.reads[0].suspension == 1 && w.reads[1].suspension == 2 && w.reads[2].suspension == 2,
          $sformatf("%s: reads ran in suspensions 1, 2 and 2 (seen %0d reads)", what, w.reads.size()));
    check_resumes(w, 2, what);
    check(w.op_ends.size() == 1 && w.reads.size() == 3 && w.op_ends[0] > w.reads[2].at,
          $sformatf("%s: the erase ended once, after every read", what));
    check(!tb_top.targets[ch][0].page_written(0, row_of(0, 20, 0)), $sformatf("%s: block 20 erased", what));
    hit("suspend_erase");
    tb_top.phy_times[ch].t_bers = 5000;
  endtask

  // program suspended for a read, program data checked in the array and read back
  static task suspend_program(int unsigned ch);
    pnf_expect program_entry;
    pnf_expect e;
    pnf_ref_page page = new();
    lun_watch w;
    string what = $sformatf("ch %0d program suspension", ch);
    program_known(ch, 1, 0, 10, 0);
    tb_top.phy_times[ch].t_prog = 30_000;
    start_watch(ch, 1, 0, w);

    page.randomize_contents();
    submit(make_desc(OPC_PROGRAM, ch, 1, 0, 31, 0, 9, 1'b1), program_entry, page);
    wait_kind(ch, 1, 0, KIND_PROGRAM);
    clocks(2000);
    submit(make_desc(OPC_READ, ch, 1, 0, 10, 0, 9), e);
    wait_done(e);
    wait_done(program_entry, 400_000);
    w.stop = 1'b1;

    check(w.reads.size() == 1 && w.reads[0].suspension == 1, $sformatf("%s: the read ran in the suspension", what));
    check_resumes(w, 1, what);
    check(w.op_ends.size() == 1 && w.reads.size() == 1 && w.op_ends[0] > w.reads[0].at,
          $sformatf("%s: the program ended once, after the read", what));
    check_raw_page(program_entry.desc, page);
    tb_top.phy_times[ch].t_prog = 2500;
    submit(make_desc(OPC_READ, ch, 1, 0, 31, 0, 9, 1'b1), e);
    wait_done(e);
    hit("suspend_program");
  endtask

  // one read at a time mid-erase: the read after the limit waits for the erase
  static task suspend_limit_corner(int unsigned ch, int unsigned limit);
    pnf_expect erase_entry;
    pnf_expect e;
    pnf_expect last;
    lun_watch w;
    pnf_ref_suspend_plan plan = new(limit, 1);
    string what = $sformatf("ch %0d suspend limit %0d", ch, limit);
    set_lun_limits(ch, 2, 1, limit, 1);
    for (int page = 0; page <= limit; page++) program_known(ch, 2, 1, 10, page);
    tb_top.phy_times[ch].t_bers = 25_000;
    start_watch(ch, 2, 1, w);

    submit(make_desc(OPC_ERASE, ch, 2, 1, 21), erase_entry);
    wait_kind(ch, 2, 1, KIND_ERASE);
    clocks(1500);
    for (int n = 0; n <= limit; n++) begin
      if (n == limit && w.op_ends.size() != 0) fail($sformatf("%s: the erase ended before the last read was sent", what));
      submit(make_desc(OPC_READ, ch, 2, 1, 10, n, 9), e);
      wait_done(e, 400_000);
      last = e;
    end
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;

    check_reads(w, plan, 1'b1, limit + 1, what);
    check_resumes(w, limit, what);
    check(erase_entry.completed_cycle < last.completed_cycle, $sformatf("%s: the erase completed before the last read", what));

    // the count starts again with the next erase
    start_watch(ch, 2, 1, w);
    submit(make_desc(OPC_ERASE, ch, 2, 1, 22), erase_entry);
    wait_kind(ch, 2, 1, KIND_ERASE);
    clocks(1500);
    submit(make_desc(OPC_READ, ch, 2, 1, 10, 0, 9), e);
    wait_done(e);
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;
    check(w.reads.size() == 1 && w.reads[0].suspension == 1,
          $sformatf("%s: the next erase is suspended again for a read", what));
    hit($sformatf("suspend_limit_%0d", limit));
    tb_top.phy_times[ch].t_bers = 5000;
  endtask

  // ten reads queued mid-erase, limit 3 and two reads per suspension, erase timeout below its parked time
  static task suspend_bounded(int unsigned ch);
    pnf_expect erase_entry;
    pnf_expect reads[$];
    pnf_expect e;
    lun_watch w;
    pnf_ref_suspend_plan plan = new(3, 2);
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    longint unsigned parked = 0;
    longint unsigned erase_start;
    string what = $sformatf("ch %0d bounded reads per suspension", ch);
    set_lun_limits(ch, 3, 0, 3, 2);
    for (int block = 10; block < 15; block++) program_known(ch, 3, 0, block, 0);
    profile.timeout[TO_ERASE] = 30_000;
    commit_profile(ch, profile);
    tb_top.phy_times[ch].t_bers = 20_000;
    start_watch(ch, 3, 0, w);

    submit(make_desc(OPC_ERASE, ch, 3, 0, 23), erase_entry);
    wait_kind(ch, 3, 0, KIND_ERASE);
    erase_start = model_now(ch);
    clocks(1500);
    for (int n = 0; n < 10; n++) begin
      submit(make_desc(OPC_READ, ch, 3, 0, 10 + n % 5, 0, 9), e, null, 0, n == 9);
      reads.push_back(e);
    end
    foreach (reads[i]) wait_done(reads[i], 400_000);
    wait_done(erase_entry, 400_000);
    w.stop = 1'b1;

    check_reads(w, plan, 1'b0, 10, what);
    check_resumes(w, 3, what);
    foreach (w.parked_to[i]) parked += w.parked_to[i] - w.parked_from[i];
    note($sformatf("%s: erase parked %0d clocks in %0d suspensions, %0d clocks from start to end", what, parked,
                   w.suspensions, w.op_ends.size() != 0 ? w.op_ends[0] - erase_start : 0));
    check(w.op_ends.size() != 0 && w.op_ends[0] - erase_start > profile.timeout[TO_ERASE] && parked > 10_000,
          $sformatf("%s: the erase was parked past its %0d-clock timeout", what, profile.timeout[TO_ERASE]));
    hit("suspend_bounded");
    tb_top.phy_times[ch].t_bers = 5000;
  endtask

  // the op ends just before the suspend's 61h reaches the lun
  static task end_before_suspend(int unsigned ch, int unsigned ce, busy_kind_e kind);
    pnf_nand_lun die = tb_top.targets[ch][ce].lun[0];
    bit seen = 1'b0;
    while (!seen) begin
      @(posedge tb_top.clk);
      if (tb_top.phy_phase_start[ch] && tb_top.phy_phase[ch] == 0 && tb_top.phy_cyc_type[ch] == CYC_CMD
          && !tb_top.phy_ce_n[ch][ce] && tb_top.phy_dq_out[ch][7:0] == SUSPEND_CMD) begin
        seen = 1'b1;
        check(die.kind == kind && die.busy_until > model_now(ch) + 1,
              $sformatf("ch %0d: the suspend reached the bus with the op still running", ch));
        die.busy_until = 0;
      end
    end
  endtask

  // DR-6: erase and program set to fail, ended just before the suspend lands
  static task suspend_finds_done(int unsigned ch);
    pnf_expect op_entry;
    pnf_expect e;
    pnf_desc_t desc;
    lun_watch w;
    for (int round = 0; round < 2; round++) begin
      bit erase = round == 0;
      int unsigned ce = 4 + round;
      string what = $sformatf("ch %0d %s ends before its suspend", ch, erase ? "erase" : "program");
      program_known(ch, ce, 0, 10, 0);
      tb_top.phy_times[ch].t_bers = 20_000;
      tb_top.phy_times[ch].t_prog = 20_000;
      desc = make_desc(erase ? OPC_ERASE : OPC_PROGRAM, ch, ce, 0, 24, 0, 9);
      if (erase) begin
        tb_top.targets[ch][ce].fail_erase(0, row_of(0, 24, 0));
        ref_model.fault_at(pnf_ref_model::block_key(desc)).erase_fail = 1'b1;
      end else begin
        tb_top.targets[ch][ce].fail_program(0, row_of(0, 24, 0));
        ref_model.fault_at(pnf_ref_model::page_key(desc)).program_fail = 1'b1;
      end
      start_watch(ch, ce, 0, w);
      submit(desc, op_entry);
      wait_kind(ch, ce, 0, erase ? KIND_ERASE : KIND_PROGRAM);
      fork
        end_before_suspend(ch, ce, erase ? KIND_ERASE : KIND_PROGRAM);
      join_none
      clocks(1500);
      submit(make_desc(OPC_READ, ch, ce, 0, 10, 0, 9), e);
      wait_done(e);
      wait_done(op_entry);
      w.stop = 1'b1;
      check(tb_top.targets[ch][ce].lun[0].suspend_commands == 1,
            $sformatf("%s: %0d suspend commands reached the lun, expected 1", what,
                      tb_top.targets[ch][ce].lun[0].suspend_commands));
      check_resumes(w, 0, what);
      check(w.reads.size() == 1 && w.op_ends.size() == 1 && w.reads[0].at > w.op_ends[0],
            $sformatf("%s: the read ran after the op", what));
      tb_top.phy_times[ch].t_bers = 5000;
      tb_top.phy_times[ch].t_prog = 2500;
    end
    hit("suspend_finds_done");
  endtask

  // background load for the latency rounds

  static bit latency_stop [NUM_CH];

  // Erases keep the ce mate busy nearly all the time and hold no page buffer. A program would hold
  // one of the two buffers through data-in and tPROG, and the read could then wait past the erase.
  static task mate_erases(int unsigned ch, int unsigned ce);
    int unsigned block = 0;
    while (!latency_stop[ch]) begin
      pnf_expect e;
      submit(make_desc(OPC_ERASE, ch, ce, 1, 50 + block % 64), e);
      wait_done(e, 400_000);
      block++;
    end
  endtask

  static task streamer(int unsigned ch, int unsigned ce);
    int unsigned n = 0;
    while (!latency_stop[ch]) begin
      pnf_expect e;
      submit(make_desc(OPC_READ, ch, ce, 0, 12, n % 2, 9), e);
      wait_done(e, 400_000);
      n++;
    end
  endtask

  // suspend-to-read latency with the ce mate erasing and three other ces streaming data out
  static task suspend_latency_rounds(int unsigned ch, bit slow, int unsigned rounds);
    string profile_name = slow ? "slow" : "reset";
    string what = $sformatf("ch %0d %s profile", ch, profile_name);
    lun_watch w;
    bus_log log = new();
    int unsigned mate_busy_rounds = 0;
    int unsigned polled_rounds = 0;
    int unsigned rb_ready_rounds = 0;
    int unsigned streamed_rounds = 0;
    longint unsigned worst = 0;
    int unsigned streamers = 3;

    if (slow) commit_profile(ch, slow_profile());
    program_known(ch, 0, 0, 10, 0);
    program_known(ch, 0, 0, 10, 1);
    for (int ce = 1; ce < 4; ce++) begin
      program_known(ch, ce, 0, 12, 0);
      program_known(ch, ce, 0, 12, 1);
    end
    tb_top.phy_times[ch].t_r = 4000;
    tb_top.phy_times[ch].t_prog = 6000;
    tb_top.phy_times[ch].t_bers = 30_000;
    latency_stop[ch] = 1'b0;
    void'($value$plusargs("STREAMERS=%d", streamers));
    fork
      mate_erases(ch, 0);
    join_none
    for (int ce = 1; ce <= streamers; ce++) begin
      fork
        automatic int unsigned streamer_ce = ce;
        streamer(ch, streamer_ce);
      join_none
    end
    start_watch(ch, 0, 0, w);
    log.ch = ch;
    fork
      watch_bus(log);
    join_none

    for (int r = 0; r < rounds; r++) begin
      pnf_expect erase_entry;
      pnf_expect e;
      pnf_nand_lun die = tb_top.targets[ch][0].lun[0];
      int unsigned suspensions = w.suspensions;
      longint unsigned latency;
      longint unsigned sent_at;
      longint unsigned suspend_at = 0;
      int unsigned other_reads = 0;
      bit polled;
      submit(make_desc(OPC_ERASE, ch, 0, 0, 100 + r), erase_entry);
      wait_kind(ch, 0, 0, KIND_ERASE, 200_000);
      clocks(2000 + $urandom_range(3000));
      log.cycles.delete();
      submit(make_desc(OPC_READ, ch, 0, 0, 10, r % 2, 9), e);
      sent_at = model_now(ch);
      wait_done(e, 400_000);
      wait_done(erase_entry, 400_000);

      // what the read waited for before its suspend
      foreach (log.cycles[i]) begin
        bus_cycle_t c = log.cycles[i];
        if (c.kind != CYC_CMD || c.at < sent_at) continue;
        if (c.ce == 0 && c.value == SUSPEND_CMD && suspend_at == 0) suspend_at = c.at;
        if (c.ce != 0 && c.value == 8'h00 && c.at < die.read_started_at) other_reads++;
      end
      note($sformatf("%s round %0d: read sent at %0d, 61h at %0d, its 00h at %0d, %0d reads of other ces started in between",
                     what, r, sent_at, suspend_at, die.read_started_at, other_reads));
      if (w.suspensions != suspensions + 1) begin
        fail($sformatf("%s round %0d: %0d suspensions took effect, expected 1 (%0d suspend commands in all, 00h at %0d, last op end at %0d)",
                       what, r, w.suspensions - suspensions, die.suspend_commands, die.read_started_at,
                       w.op_ends.size() != 0 ? w.op_ends[$] : 0));
        continue;
      end
      latency = die.read_started_at - die.suspend_ready_at;
      check(die.read_started_at > die.suspend_ready_at, $sformatf("%s round %0d: 00h before the suspend busy ended", what, r));
      check(latency < SUSPEND_LATENCY_LIMIT,
            $sformatf("%s round %0d: 00h %0d clocks after the suspend busy ended", what, r, latency));
      if (latency > worst) worst = latency;
      if (w.mate_busy_at_ready[$]) mate_busy_rounds++;
      if (w.mate_busy_at_ready[$] && w.rb_ready_before_read[$]) rb_ready_rounds++;
      check_hold(log, 0, 0, die.suspend_ready_at, w.mate_busy_at_ready[$] && !w.rb_ready_before_read[$],
                 $sformatf("%s round %0d", what, r), polled);
      if (polled) polled_rounds++;
      foreach (log.cycles[i]) begin
        if (log.cycles[i].kind == CYC_DOUT && log.cycles[i].ce != 0) begin
          streamed_rounds++;
          break;
        end
      end
    end

    latency_stop[ch] = 1'b1;
    log.stop = 1'b1;
    w.stop = 1'b1;
    note($sformatf("%s: worst %0d clocks over %0d rounds, ce mate busy at %0d ready ends, r/b# high before the 00h in %0d of them, ready polled in %0d, other ces streaming in %0d",
                   what, worst, rounds, mate_busy_rounds, rb_ready_rounds, polled_rounds, streamed_rounds));
    check(mate_busy_rounds * 2 >= rounds, $sformatf("%s: ce mate busy at only %0d of %0d rounds", what, mate_busy_rounds, rounds));
    check(streamed_rounds == rounds, $sformatf("%s: other ces streamed in only %0d of %0d rounds", what, streamed_rounds, rounds));
    if (!latency_rounds.exists(profile_name)) begin
      latency_rounds[profile_name] = 0;
      latency_worst[profile_name] = 0;
    end
    latency_rounds[profile_name] += rounds;
    if (worst >= latency_worst[profile_name]) begin
      latency_worst[profile_name] = worst;
      latency_worst_where[profile_name] = $sformatf("ch %0d", ch);
    end
    hit($sformatf("suspend_latency_%s", profile_name));
  endtask

  static function void report_latency();
    foreach (latency_rounds[name]) begin
      $display("SUSPEND_LATENCY %s profile: worst %0d clocks (%s) over %0d rounds, limit %0d", name,
               latency_worst[name], latency_worst_where[name], latency_rounds[name], SUSPEND_LATENCY_LIMIT);
    end
  endfunction

  static task suspend_setup();
    hold_reset();
    set_nand_times(1500, 2500, 5000);
    bring_up();
    for (int ch = 0; ch < NUM_CH; ch++) load_suspend_programs(ch);
  endtask

  static task test_suspend();
    suspend_setup();
    fork
      suspend_erase_basic(0);
      suspend_program(1);
      suspend_limit_corner(2, 3);
      suspend_limit_corner(3, 2);
      suspend_bounded(4);
      suspend_finds_done(5);
      suspend_latency_rounds(6, 1'b0, 3);
      suspend_latency_rounds(7, 1'b1, 3);
    join
    wait_quiet(400_000);
    report_latency();
    check_ring_idle();
  endtask

  // the latency measurement alone, on every channel and more rounds
  static task test_suspend_latency();
    int unsigned rounds = 6;
    void'($value$plusargs("ROUNDS=%d", rounds));
    suspend_setup();

    // the completion poller is a child of this process too, so wait fork runs in a block of its own
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            suspend_latency_rounds(channel, channel >= NUM_CH / 2, rounds);
          join_none
        end
        wait fork;
      end
    join
    wait_quiet(400_000);
    report_latency();
    check_ring_idle();
  endtask

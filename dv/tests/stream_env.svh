  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned SUSPEND_PC = 56;
  localparam int unsigned RESUME_PC = 61;
  localparam int unsigned SUSPEND_LATENCY_LIMIT = 600;
  localparam bit [7:0] SUSPEND_CMD = 8'h61;
  localparam bit [7:0] RESUME_CMD = 8'hD2;
  localparam bit [7:0] READ_OFFSET_FEATURE = 8'h89;
  localparam int unsigned SIDE_WINDOW = 2;

  static int unsigned cover_hits[string];
  static int unsigned channel_epoch[NUM_CH];

  static function void hit(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  static task reg_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] mask = '1,
                            string what = "");
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (value & mask),
          $sformatf("register %s (%05h) reads %08h, expected %08h under mask %08h", what, addr, data, value, mask));
  endtask

  // phy model handles

  static function longint unsigned model_now(int unsigned ch);
    case (ch)
      0: return tb_stream_top.g_ch[0].u_phy.now;
      1: return tb_stream_top.g_ch[1].u_phy.now;
      2: return tb_stream_top.g_ch[2].u_phy.now;
      default: return tb_stream_top.g_ch[3].u_phy.now;
    endcase
  endfunction

  static function void phy_profile(int unsigned ch, int unsigned epoch, pnf_profile_t profile);
    case (ch)
      0: tb_stream_top.g_ch[0].u_phy.set_profile(epoch, profile);
      1: tb_stream_top.g_ch[1].u_phy.set_profile(epoch, profile);
      2: tb_stream_top.g_ch[2].u_phy.set_profile(epoch, profile);
      default: tb_stream_top.g_ch[3].u_phy.set_profile(epoch, profile);
    endcase
  endfunction

  static function void phy_dout(int unsigned ch, int unsigned ce, int unsigned epoch, output longint unsigned beats,
                                   output longint unsigned dout_clocks);
    case (ch)
      0: begin
        beats = tb_stream_top.g_ch[0].u_phy.ce_dout_beats[ce][epoch];
        dout_clocks = tb_stream_top.g_ch[0].u_phy.ce_dout_clocks[ce][epoch];
      end
      1: begin
        beats = tb_stream_top.g_ch[1].u_phy.ce_dout_beats[ce][epoch];
        dout_clocks = tb_stream_top.g_ch[1].u_phy.ce_dout_clocks[ce][epoch];
      end
      2: begin
        beats = tb_stream_top.g_ch[2].u_phy.ce_dout_beats[ce][epoch];
        dout_clocks = tb_stream_top.g_ch[2].u_phy.ce_dout_clocks[ce][epoch];
      end
      default: begin
        beats = tb_stream_top.g_ch[3].u_phy.ce_dout_beats[ce][epoch];
        dout_clocks = tb_stream_top.g_ch[3].u_phy.ce_dout_clocks[ce][epoch];
      end
    endcase
  endfunction

  static function longint unsigned phy_checked(int unsigned ch, int unsigned epoch);
    case (ch)
      0: return tb_stream_top.g_ch[0].u_phy.checked_cycles[epoch];
      1: return tb_stream_top.g_ch[1].u_phy.checked_cycles[epoch];
      2: return tb_stream_top.g_ch[2].u_phy.checked_cycles[epoch];
      default: return tb_stream_top.g_ch[3].u_phy.checked_cycles[epoch];
    endcase
  endfunction

  // banks and epochs

  static task read_epochs();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic [31:0] status;
      reg_read(ch_reg(ch, CH_STATUS), status);
      channel_epoch[ch] = status[7:0];
    end
  endtask

  static function int unsigned shadow_bank(int unsigned ch);
    return (channel_epoch[ch] + 1) % 2;
  endfunction

  static task commit_channel(int unsigned ch);
    commit_profile(ch, pnf_seq_default_pkg::default_profile());
  endtask

  // the phy model is given the profile of the new epoch before the commit
  static task commit_profile(int unsigned ch, pnf_profile_t profile);
    logic [31:0] status;
    int unsigned next = (channel_epoch[ch] + 1) % 256;
    phy_profile(ch, next, profile);
    reg_write(ch_reg(ch, CH_COMMIT), 32'h1);
    channel_epoch[ch] = next;
    ref_model.read_bank[ch] = next % 2;
    reg_read(ch_reg(ch, CH_STATUS), status);
    check(status[7:0] == next, $sformatf("ch %0d: CH_STATUS.EPOCH is %0d after a commit, expected %0d", ch, status[7:0],
                                         next));
  endtask

  // CH_COPY, with the reference model's retry tables copied the same way
  static task copy_bank(int unsigned ch);
    int unsigned from = channel_epoch[ch] % 2;
    int unsigned to = shadow_bank(ch);
    reg_write(ch_reg(ch, CH_COPY), 32'h1);
    ref_model.bank_retry_len[ch][to] = ref_model.bank_retry_len[ch][from];
    for (int index = 0; index < LUNS_PER_CH; index++) begin
      for (int k = 0; k < 16; k++) ref_model.retry_offset[ch][to][index][k] = ref_model.retry_offset[ch][from][index][k];
    end
  endtask

  static task wait_shadow_free(int unsigned ch, output logic [31:0] status, input int unsigned limit = 300_000);
    longint unsigned start = tb_stream_top.cycle;
    do begin
      reg_read(ch_reg(ch, CH_STATUS), status);
      if (!status[CH_STATUS_SHADOW_BUSY]) return;
      clocks(200);
    end while (tb_stream_top.cycle - start < limit);
    fail($sformatf("ch %0d: SHADOW_BUSY still set %0d clocks after the commit", ch, limit));
  endtask

  // profiles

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

  static function logic [31:0] phase_value(pnf_profile_t profile, int unsigned cycle_type, int unsigned phase);
    return {18'd0, profile.cyc[cycle_type][phase].vec, profile.cyc[cycle_type][phase].count};
  endfunction

  // every profile field into the shadow bank
  static task write_shadow_profile(int unsigned ch, pnf_profile_t profile);
    for (int cyc = 0; cyc < NUM_CYC_TYPES; cyc++) begin
      for (int ph = 0; ph < NUM_PHASES; ph++) reg_write(shadow_reg(ch, phase_reg(cyc, ph)), phase_value(profile, cyc, ph));
    end
    reg_write(shadow_reg(ch, BANK_T_WB), profile.t_wb);
    reg_write(shadow_reg(ch, BANK_T_WHR), profile.t_whr);
    reg_write(shadow_reg(ch, BANK_T_ADL), profile.t_adl);
    reg_write(shadow_reg(ch, BANK_T_CCS), profile.t_ccs);
    reg_write(shadow_reg(ch, BANK_T_RR), profile.t_rr);
    reg_write(shadow_reg(ch, BANK_POLL), profile.poll_interval);
    reg_write(shadow_reg(ch, BANK_ADDR_FORMAT), {19'd0, profile.block_bits, 4'd0, profile.page_bits});
    reg_write(shadow_reg(ch, BANK_SUSP_BIT), profile.susp_bit);
    for (int c = 0; c < NUM_TO_CLASSES; c++) reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * c)), profile.timeout[c]);
  endtask

  // retry tables

  static function void ladder(output bit [7:0] offsets[$], input int unsigned length, input bit [7:0] first = 8'h00,
                                 input bit [7:0] stride = 8'h10);
    offsets.delete();
    offsets.push_back(8'h00);
    for (int k = 1; k <= length; k++) offsets.push_back(8'(first + stride * k));
  endfunction

  static function void slot_counts(output int unsigned counts[SLOTS_PER_PAGE], input int unsigned background,
                                      input bit [15:0] failing, input int unsigned failing_count);
    foreach (counts[k]) counts[k] = failing[k] ? failing_count : background;
  endfunction

  static task load_retry_table(int unsigned ch, int unsigned ce, int unsigned lun, bit [7:0] offsets[$]);
    int unsigned bank = shadow_bank(ch);
    int unsigned index = 2 * ce + lun;
    foreach (offsets[k]) begin
      reg_write(shadow_reg(ch, BANK_RETRY + 20'(16'h40 * index + 4 * k)), {24'd0, offsets[k]});
      ref_model.retry_offset[ch][bank][index][k] = offsets[k];
    end
  endtask

  static task set_retry_length(int unsigned ch, int unsigned length);
    reg_write(shadow_reg(ch, BANK_RETRY_LEN), length);
    ref_model.bank_retry_len[ch][shadow_bank(ch)] = length;
  endtask

  static task no_suspension(int unsigned ch, int unsigned ce);
    for (int lun = 0; lun < 2; lun++) reg_write(lun_reg(ch, ce, lun, LUN_LIMITS), 32'h0000_0420);
  endtask

  // bit errors that fall with the read offset, in the nand model and the reference model
  static function void inject_retry_errors(pnf_desc_t desc, int unsigned counts[SLOTS_PER_PAGE], bit [7:0] right,
                                              int unsigned floor_count, int unsigned step_count);
    pnf_nand_error_spec spec = new(0);
    pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    foreach (counts[k]) begin
      spec.base[k] = counts[k];
      fault.bit_errors[k] = counts[k];
    end
    spec.floor_errors = floor_count;
    spec.step = step_count;
    spec.right_offset = right;
    fault.retry_model = 1'b1;
    fault.right_offset = right;
    fault.floor_errors = floor_count;
    fault.step_errors = step_count;
    fault.uncertain = '0;
    fault.has_errors = 1'b1;
    tb_stream_top.targets[desc.ch][desc.ce].set_errors(desc.lun, row_of(desc.lun, desc.block, desc.page), spec);
  endfunction

  static function void clear_errors(pnf_desc_t desc);
    pnf_nand_error_spec spec = new(0);
    pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    fault.has_errors = 1'b0;
    fault.retry_model = 1'b0;
    fault.uncertain = '0;
    tb_stream_top.targets[desc.ch][desc.ce].set_errors(desc.lun, row_of(desc.lun, desc.block, desc.page), spec);
  endfunction

  static function bit [23:0] row_of(int unsigned lun, int unsigned block, int unsigned page);
    return 24'((lun << 20) | ((block & 12'hFFF) << 8) | (page & 8'hFF));
  endfunction

  // nand event log of one target

  static function void start_log(int unsigned ch, int unsigned ce);
    tb_stream_top.targets[ch][ce].events.delete();
    tb_stream_top.targets[ch][ce].log_events = 1'b1;
  endfunction

  static function int unsigned count_events(int unsigned ch, int unsigned ce, bit [7:0] cmd, int lun = -2);
    int unsigned count = 0;
    foreach (tb_stream_top.targets[ch][ce].events[i]) begin
      if (tb_stream_top.targets[ch][ce].events[i].cmd == cmd &&
          (lun == -2 || tb_stream_top.targets[ch][ce].events[i].lun == lun)) count++;
    end
    return count;
  endfunction

  static function int first_event_after(int unsigned ch, int unsigned ce, longint unsigned at, bit [7:0] cmd);
    foreach (tb_stream_top.targets[ch][ce].events[i]) begin
      if (tb_stream_top.targets[ch][ce].events[i].at > at && tb_stream_top.targets[ch][ce].events[i].cmd == cmd) return i;
    end
    return -1;
  endfunction

  static function void offset_writes(int unsigned ch, int unsigned ce, ref pnf_nand_event_t found[$]);
    found.delete();
    foreach (tb_stream_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t event_record = tb_stream_top.targets[ch][ce].events[i];
      if (event_record.cmd inside {8'hEF, 8'hD5} && event_record.feature_addr == READ_OFFSET_FEATURE) begin
        found.push_back(event_record);
      end
    end
  endfunction

  static task wait_offset_writes(int unsigned ch, int unsigned ce, int unsigned count, int unsigned limit = 200_000);
    pnf_nand_event_t found[$];
    longint unsigned start = tb_stream_top.cycle;
    do begin
      clocks(1);
      offset_writes(ch, ce, found);
    end while (found.size() < count && tb_stream_top.cycle - start < limit);
    check(found.size() >= count, $sformatf("ch %0d ce %0d: %0d read-offset feature writes seen, waited for %0d", ch,
                                           ce, found.size(), count));
  endtask

  // feature writes of one retry loop: entries 1 to steps of the bank, then entry 0 when there was a step
  static function void check_offset_writes(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned bank,
                                              int unsigned epoch, int unsigned steps, string what);
    pnf_nand_event_t found[$];
    bit [7:0] want[$];
    int unsigned index = 2 * ce + lun;
    offset_writes(ch, ce, found);
    for (int k = 1; k <= steps; k++) want.push_back(ref_model.retry_offset[ch][bank][index][k]);
    if (steps != 0) want.push_back(ref_model.retry_offset[ch][bank][index][0]);
    check(found.size() == want.size(), $sformatf("%s: %0d read-offset feature writes on the bus, expected %0d", what,
                                                  found.size(), want.size()));
    foreach (found[i]) begin
      if (i >= want.size()) break;
      check(found[i].value[7:0] == want[i] && found[i].epoch == epoch,
            $sformatf("%s: feature write %0d sets offset %02h in epoch %0d, expected %02h in epoch %0d", what, i,
                      found[i].value[7:0], found[i].epoch, want[i], epoch));
    end
  endfunction

  // suspension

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

  static task write_shadow_suspend(int unsigned ch);
    for (int i = 0; i < 8; i++) reg_write(shadow_reg(ch, BANK_SEQ + 20'(4 * (SUSPEND_PC + i))), suspend_mi(i));
    reg_write(shadow_reg(ch, BANK_ENTRY + 4 * EP_SUSPEND), 32'h8000_0000 | SUSPEND_PC);
    reg_write(shadow_reg(ch, BANK_ENTRY + 4 * EP_RESUME), 32'h8000_0000 | RESUME_PC);
  endtask

  // committed, then written into the other bank too, so that every later epoch has them
  static task load_suspend_programs(int unsigned ch);
    write_shadow_suspend(ch);
    commit_channel(ch);
    write_shadow_suspend(ch);
    reg_expect(active_reg(ch, BANK_ENTRY + 4 * EP_SUSPEND), 32'h8000_0000 | SUSPEND_PC, '1, "active EP_SUSPEND");
    reg_expect(active_reg(ch, BANK_ENTRY + 4 * EP_RESUME), 32'h8000_0000 | RESUME_PC, '1, "active EP_RESUME");
  endtask

  static task set_lun_limits(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned limit,
                                int unsigned per_suspend, int unsigned bypass = 4);
    reg_write(lun_reg(ch, ce, lun, LUN_LIMITS), (bypass << 8) | (per_suspend << 4) | limit);
  endtask

  typedef struct {
    longint unsigned at;
    int unsigned     row;
    int unsigned     suspension;
  } read_start_t;

  // what one nand lun did, in model time
  class lun_watch;
    int unsigned     ch;
    int unsigned     ce;
    int unsigned     lun;
    read_start_t     reads[$];
    longint unsigned op_ends[$];
    longint unsigned ready_at[$];
    int unsigned     suspensions;
    bit              stop;
  endclass

  static task watch_lun(lun_watch w);
    pnf_nand_lun die = tb_stream_top.targets[w.ch][w.ce].lun[w.lun];
    longint unsigned last_read = die.read_started_at;
    longint unsigned ends = die.ops_done[KIND_ERASE] + die.ops_done[KIND_PROGRAM];
    longint unsigned readies = die.ops_done[KIND_SUSPEND];
    bit was_suspended = die.suspended;
    while (!w.stop) begin
      @(posedge tb_stream_top.clk);
      if (die.suspended != was_suspended) begin
        if (die.suspended) w.suspensions++;
        was_suspended = die.suspended;
      end
      if (die.ops_done[KIND_SUSPEND] != readies) begin
        readies = die.ops_done[KIND_SUSPEND];
        w.ready_at.push_back(die.suspend_ready_at);
      end
      if (die.read_started_at != last_read) begin
        last_read = die.read_started_at;
        w.reads.push_back('{at: last_read, row: die.read_started_row, suspension: die.suspended ? w.suspensions : 0});
      end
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

  static task wait_kind(int unsigned ch, int unsigned ce, int unsigned lun, busy_kind_e kind,
                           int unsigned limit = 200_000);
    longint unsigned start = tb_stream_top.cycle;
    while (tb_stream_top.targets[ch][ce].lun[lun].kind != kind && tb_stream_top.cycle - start < limit) clocks(1);
    if (tb_stream_top.targets[ch][ce].lun[lun].kind != kind) begin
      fail($sformatf("ch %0d ce %0d lun %0d never became busy with %s", ch, ce, lun, kind.name()));
      give_up();
    end
  endtask

  static task wait_read_started(int unsigned ch, int unsigned ce, int unsigned lun, longint unsigned done_before,
                                   string what);
    longint unsigned start = tb_stream_top.cycle;
    while (tb_stream_top.targets[ch][ce].lun[lun].ops_done[KIND_READ] == done_before &&
           tb_stream_top.cycle - start < 200_000) clocks(1);
    if (tb_stream_top.targets[ch][ce].lun[lun].ops_done[KIND_READ] == done_before) begin
      fail($sformatf("%s: the array read never ended", what));
      give_up();
    end
  endtask

  // The first read of each suspension must issue its 00h within the limit after the suspend busy
  // ended. A second read of the same suspension waits for the first one's data-out.
  static function void check_suspend_latency(lun_watch w, string what);
    foreach (w.reads[i]) begin
      longint unsigned ready;
      if (w.reads[i].suspension == 0 || (i > 0 && w.reads[i-1].suspension == w.reads[i].suspension)) continue;
      if (w.reads[i].suspension > w.ready_at.size()) begin
        fail($sformatf("%s: read %0d ran in suspension %0d, but only %0d suspend busy times ended", what, i,
                       w.reads[i].suspension, w.ready_at.size()));
        continue;
      end
      ready = w.ready_at[w.reads[i].suspension - 1];
      note($sformatf("%s: read %0d issued 00h %0d clocks after the suspend busy ended", what, i, w.reads[i].at - ready));
      hit("suspend_latency_measured");
      check(w.reads[i].at >= ready && w.reads[i].at - ready <= SUSPEND_LATENCY_LIMIT,
            $sformatf("%s: read %0d issued 00h %0d clocks after the suspend busy ended, limit %0d", what, i,
                      w.reads[i].at - ready, SUSPEND_LATENCY_LIMIT));
    end
  endfunction

  static function void check_resumes(lun_watch w, int unsigned suspensions, string what);
    pnf_nand_lun die = tb_stream_top.targets[w.ch][w.ce].lun[w.lun];
    check(w.suspensions == suspensions,
          $sformatf("%s: %0d suspensions took effect, expected %0d", what, w.suspensions, suspensions));
    check(die.resume_commands == suspensions,
          $sformatf("%s: %0d resume commands, expected %0d", what, die.resume_commands, suspensions));
  endfunction

  // a target of its own busy times, so that one lun can be slow while the channel is not
  static function void target_times(int unsigned ch, int unsigned ce, longint unsigned t_bers,
                                       longint unsigned t_prog = 0);
    pnf_nand_times own = new();
    own.t_r = tb_stream_top.phy_times[ch].t_r;
    own.t_prog = (t_prog != 0) ? t_prog : tb_stream_top.phy_times[ch].t_prog;
    own.t_bers = t_bers;
    tb_stream_top.targets[ch][ce].times = own;
  endfunction

  static function void shared_times(int unsigned ch, int unsigned ce);
    tb_stream_top.targets[ch][ce].times = tb_stream_top.phy_times[ch];
  endfunction

  // commands

  static task run_wait(pnf_desc_t desc, output pnf_expect e, input int unsigned limit = 400_000);
    submit(desc, e);
    wait_done(e, limit);
  endtask

  static task program_known(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block,
                               int unsigned page, int unsigned t_level = 9, bit scramble = 1'b0);
    pnf_expect e;
    run_wait(make_desc(OPC_PROGRAM, ch, ce, lun, block, page, t_level, scramble), e);
  endtask

  static function pnf_desc_t pair_desc(pnf_opcode_e opcode, int unsigned ch, int unsigned ce, int unsigned lun,
                                          int unsigned block, int unsigned page = 0, bit scramble = 1'b0);
    pnf_desc_t desc = make_desc(opcode, ch, ce, lun, block, page, 9, scramble);
    desc.flags[FLAG_MULTI_PLANE] = 1'b1;
    return desc;
  endfunction

  // every descriptor handed to the command driver has been transferred
  static task wait_accepted(int unsigned limit = 100_000);
    longint unsigned start = tb_stream_top.cycle;
    while ((cmd_queue.size() != 0 || tb_stream_top.s_cmd_tvalid) && tb_stream_top.cycle - start < limit) clocks(1);
    check(cmd_queue.size() == 0, $sformatf("%0d descriptors still wait for s_cmd after %0d clocks", cmd_queue.size(), limit));
  endtask

  // programs and read-backs on the channels not skipped, a few in flight per channel
  static bit side_stop;
  static int unsigned side_running;

  static task side_traffic(int unsigned ch);
    pnf_expect window[$];
    int unsigned n = 0;
    while (!side_stop) begin
      pnf_expect e;
      pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, n % NUM_CE, 1, 900 + n / 64, (n / 4) % 16, 1 + n % T_LEVEL_MAX,
                                  n % 2 == 1);
      while (window.size() >= SIDE_WINDOW) begin
        if (window[0].completed) void'(window.pop_front());
        else clocks(32);
      end
      submit(desc, e);
      window.push_back(e);
      desc.opcode = OPC_READ;
      submit(desc, e);
      window.push_back(e);
      n++;
    end
  endtask

  static task side_traffic_start(int unsigned skip, int unsigned skip_too = NUM_CH);
    side_stop = 1'b0;
    side_running = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch == skip || ch == skip_too) continue;
      fork
        automatic int unsigned channel = ch;
        begin
          side_running++;
          side_traffic(channel);
          side_running--;
        end
      join_none
    end
  endtask

  static task side_traffic_stop();
    side_stop = 1'b1;
    clocks(1);
    while (side_running != 0) clocks(16);
  endtask

  // per-lun error counts against the completions seen
  static task check_error_counts();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < NUM_CE; ce++) begin
        for (int lun = 0; lun < 2; lun++) begin
          int unsigned g = 16 * ch + 2 * ce + lun;
          reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), ref_model.error_count[g], 32'h0000_FFFF,
                     $sformatf("LUN_STATUS.ERR_COUNT of ch %0d ce %0d lun %0d", ch, ce, lun));
        end
      end
    end
  endtask

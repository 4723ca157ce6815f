  // retry program in the free words above the reset contents, which end with the pair code at 51
  localparam int unsigned RETRY_READ_PC = 52;
  localparam int unsigned RETRY_RESTORE_PC = 60;
  localparam int unsigned EP_RETRY_READ_NUM = 8;
  localparam int unsigned EP_RETRY_RESTORE_NUM = 14;
  localparam bit [7:0] READ_OFFSET_FEATURE = 8'h89;

  static int unsigned channel_epoch [NUM_CH];

  static function int unsigned shadow_bank(int unsigned ch);
    return (channel_epoch[ch] + 1) % 2;
  endfunction

  // retry read and restore with a target-scope EFh of feature 89h
  static task load_retry_program(int unsigned ch);
    logic [31:0] program_words [11];
    program_words = '{mi(7, {10'd0, 2'd1, READ_OFFSET_FEATURE, 8'hEF}), mi(5, 28'd4), mi(1, 28'h00), mi(2, 28'h000),
                      mi(1, 28'h30), mi(5, 28'd0), mi(4, 28'h100), mi(0, 0),
                      mi(7, {10'd0, 2'd2, READ_OFFSET_FEATURE, 8'hEF}), mi(5, 28'd4), mi(0, 0)};
    foreach (program_words[i]) reg_write(shadow_reg(ch, BANK_SEQ + 20'(4 * (RETRY_READ_PC + i))), program_words[i]);
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * EP_RETRY_READ_NUM)), 32'h8000_0100 | RETRY_READ_PC);
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * EP_RETRY_RESTORE_NUM)), 32'h8000_0100 | RETRY_RESTORE_PC);
  endtask

  // retry offsets (P1) of one lun in the shadow bank, entry 0 first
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

  // the phy model checks every epoch against a profile it was given
  static function void recovery_phy_profile(int unsigned ch, int unsigned epoch);
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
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

  static task commit_channel(int unsigned ch);
    recovery_phy_profile(ch, (channel_epoch[ch] + 1) % 256);
    reg_write(ch_reg(ch, CH_COMMIT), 32'h1);
    channel_epoch[ch] = (channel_epoch[ch] + 1) % 256;
    ref_model.read_bank[ch] = channel_epoch[ch] % 2;
  endtask

  static task read_epochs();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic [31:0] status;
      reg_read(ch_reg(ch, CH_STATUS), status);
      channel_epoch[ch] = status[7:0];
    end
  endtask

  // suspension needs software entries that these tests do not load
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
    tb_top.targets[desc.ch][desc.ce].set_errors(desc.lun, row_of(desc.lun, desc.block, desc.page), spec);
  endfunction

  static function void clear_errors(pnf_desc_t desc);
    pnf_nand_error_spec spec = new(0);
    pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(desc));
    fault.has_errors = 1'b0;
    fault.retry_model = 1'b0;
    fault.uncertain = '0;
    tb_top.targets[desc.ch][desc.ce].set_errors(desc.lun, row_of(desc.lun, desc.block, desc.page), spec);
  endfunction

  // nand event log of one target
  static function void start_log(int unsigned ch, int unsigned ce);
    tb_top.targets[ch][ce].events.delete();
    tb_top.targets[ch][ce].log_events = 1'b1;
  endfunction

  static function void offset_writes(int unsigned ch, int unsigned ce, ref pnf_nand_event_t found[$]);
    found.delete();
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t event_record = tb_top.targets[ch][ce].events[i];
      if (event_record.cmd inside {8'hEF, 8'hD5} && event_record.feature_addr == READ_OFFSET_FEATURE) begin
        found.push_back(event_record);
      end
    end
  endfunction

  static function int unsigned count_events(int unsigned ch, int unsigned ce, bit [7:0] cmd, int lun = -2);
    int unsigned count = 0;
    foreach (tb_top.targets[ch][ce].events[i]) begin
      if (tb_top.targets[ch][ce].events[i].cmd == cmd && (lun == -2 || tb_top.targets[ch][ce].events[i].lun == lun)) count++;
    end
    return count;
  endfunction

  static task wait_offset_writes(int unsigned ch, int unsigned ce, int unsigned count, int unsigned limit = 200_000);
    pnf_nand_event_t found[$];
    longint unsigned start = tb_top.cycle;
    do begin
      clocks(1);
      offset_writes(ch, ce, found);
    end while (found.size() < count && tb_top.cycle - start < limit);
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

  static task wait_lun_kind(int unsigned ch, int unsigned ce, int unsigned lun, busy_kind_e kind,
                               int unsigned limit = 200_000);
    longint unsigned start = tb_top.cycle;
    while (tb_top.targets[ch][ce].lun[lun].kind != kind && tb_top.cycle - start < limit) begin
      clocks(4);
    end
    check(tb_top.targets[ch][ce].lun[lun].kind == kind,
          $sformatf("ch %0d ce %0d lun %0d never became busy with %s", ch, ce, lun, kind.name()));
  endtask

  // program a page with fresh data and wait for it
  static task program_page(int unsigned ch, int unsigned ce, int unsigned lun, int unsigned block, int unsigned page,
                              int unsigned t_level, bit scramble = 1'b0);
    pnf_expect e;
    submit(make_desc(OPC_PROGRAM, ch, ce, lun, block, page, t_level, scramble), e);
    wait_done(e, 400_000);
  endtask

  static task wait_sweep_done(int unsigned ch, int unsigned limit = 20_000);
    logic [31:0] status;
    longint unsigned start = tb_top.cycle;
    do begin
      reg_read(ch_reg(ch, CH_STATUS), status);
      if (!status[CH_STATUS_SWEEP_BUSY]) break;
      clocks(32);
    end while (tb_top.cycle - start < limit);
    check(!status[CH_STATUS_SWEEP_BUSY], $sformatf("ch %0d: CH_STATUS.SWEEP_BUSY still set %0d clocks after the sweep began",
                                                   ch, limit));
  endtask

  // programs with read-back on one CE
  static task bystander_traffic(int unsigned ch, int unsigned ce, int unsigned count);
    pnf_expect waiting[$];
    pnf_expect e;
    for (int n = 0; n < count; n++) begin
      submit(make_desc(OPC_PROGRAM, ch, ce, n % 2, 90 + n, 0, 9, n % 2), e);
      waiting.push_back(e);
      submit(make_desc(OPC_READ, ch, ce, n % 2, 90 + n, 0, 9, n % 2), e);
      waiting.push_back(e);
    end
    foreach (waiting[i]) wait_done(waiting[i], 400_000);
  endtask

  static function void only(pnf_expect e, pnf_status_e status);
    e.status_mask = '0;
    e.allow(status);
  endfunction

  static task wait_data_beats(int unsigned ch, longint unsigned from, longint unsigned count,
                                 int unsigned limit = 400_000);
    longint unsigned start = tb_top.cycle;
    while (tb_top.data_beats[ch] - from < count && tb_top.cycle - start < limit) clocks(1);
    check(tb_top.data_beats[ch] - from >= count, $sformatf("ch %0d: %0d data beats seen, waited for %0d", ch,
                                                           tb_top.data_beats[ch] - from, count));
  endtask

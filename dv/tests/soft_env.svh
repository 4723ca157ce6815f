  // soft recovery, ring build

  localparam int unsigned SOFT_RETRY_PC = 52;
  localparam int unsigned SOFT_CES = 2;

  static int unsigned lun_soft_expected [NUM_CH * 16];

  // the bank of the last loop stays busy until its restore has ended
  static task soft_shadow_idle(int unsigned ch, int unsigned limit = 200_000);
    logic [31:0] status;
    longint unsigned start = tb_top.cycle;
    do begin
      reg_read(ch_reg(ch, CH_STATUS), status);
      if (!status[CH_STATUS_SHADOW_BUSY]) break;
      clocks(32);
    end while (tb_top.cycle - start < limit);
    check(!status[CH_STATUS_SHADOW_BUSY], $sformatf("ch %0d: SHADOW_BUSY still set after %0d clocks", ch, limit));
  endtask

  // retry read and restore with the given scope, retry offsets 0, F0h, E0h... with entry 0 at
  // SOFT_ENTRY0, soft entries at P1 = k, into the shadow bank of one channel
  static task soft_bank(int unsigned ch, int unsigned retry_len, int unsigned soft_len,
                           logic [31:0] magnitudes = SOFT_MAG_RESET, bit target = 1'b1);
    bit [7:0] offsets[$];
    logic [31:0] value;
    soft_shadow_idle(ch);
    owed_retry_program(ch, SOFT_RETRY_PC, target);
    for (int ce = 0; ce < SOFT_CES; ce++) begin
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, 7, 8'h00, 8'hF0);
        offsets[0] = SOFT_ENTRY0;
        load_retry_table(ch, ce, lun, offsets);
        for (int k = 0; k < 8; k++) reg_write(shadow_reg(ch, BANK_SOFT + 20'(32 * (2 * ce + lun) + 4 * k)), k);
      end
    end
    set_retry_length(ch, retry_len);
    reg_read(shadow_reg(ch, BANK_LDPC_CFG), value);
    reg_write(shadow_reg(ch, BANK_LDPC_CFG), (value & ~32'h0700_0000) | (soft_len << 24));
    reg_write(shadow_reg(ch, BANK_SOFT_MAG), magnitudes);
  endtask

  static task soft_channel(int unsigned ch, int unsigned retry_len, int unsigned soft_len,
                              logic [31:0] magnitudes = SOFT_MAG_RESET, bit target = 1'b1);
    for (int ce = 0; ce < SOFT_CES; ce++) no_suspension(ch, ce);
    soft_bank(ch, retry_len, soft_len, magnitudes, target);
    commit_channel(ch);
  endtask

  static task soft_start(longint unsigned t_r = 1000);
    hold_reset();
    set_nand_times(t_r, 2000, 3000);
    bring_up();
    soft_require();
    cqe_record = 1'b1;
    read_epochs();
    foreach (lun_soft_expected[g]) lun_soft_expected[g] = 0;
  endtask

  // a read that went through its soft loop and completed SUCCESS counts in LUN_SOFT
  static function void soft_counted(pnf_expect e);
    if (e.got_status == ST_SUCCESS) lun_soft_expected[16 * e.desc.ch + 2 * e.desc.ce + e.desc.lun]++;
  endfunction

  // a read that a die reset or timeout ends carries no soft flag
  static function void soft_stopped(pnf_expect e, pnf_status_e status);
    only(e, status);
    soft_flag.delete(e.desc.cid);
  endfunction

  static function bit [7:0] read_offset(int unsigned ch, int unsigned ce, int unsigned lun);
    return tb_top.targets[ch][ce].lun[lun].features[8'h89][7:0];
  endfunction

  // entry 0 written back after the last offset write, and the lun left there
  static task wait_entry0(int unsigned ch, int unsigned ce, int unsigned lun, string what, int unsigned limit = 200_000);
    longint unsigned start = tb_top.cycle;
    while (read_offset(ch, ce, lun) != SOFT_ENTRY0 && tb_top.cycle - start < limit) clocks(16);
    check(read_offset(ch, ce, lun) == SOFT_ENTRY0, $sformatf("%s: read offset of lun %0d is %02h, expected entry 0 (%02h)",
                                                             what, lun, read_offset(ch, ce, lun), SOFT_ENTRY0));
  endtask

  static task soft_submit(pnf_desc_t desc, soft_kind_e kinds[SLOTS_PER_PAGE], output pnf_expect e,
                             input bit [15:0] fail_map, input int unsigned retry_len, input bit soft_loop = 1'b1);
    desc.opcode = OPC_READ;
    soft_inject(desc, kinds);
    submit(desc, e);
    soft_expect(e, fail_map, retry_len, soft_loop);
  endtask

  static task check_soft_counts();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < NUM_CE; ce++) begin
        for (int lun = 0; lun < 2; lun++) begin
          reg_expect(lun_reg(ch, ce, lun, LUN_SOFT), lun_soft_expected[16 * ch + 2 * ce + lun], 32'h0000_FFFF,
                     $sformatf("LUN_SOFT of ch %0d ce %0d lun %0d", ch, ce, lun));
        end
      end
    end
  endtask

  // a completion whose status ended the read early carries no soft flag
  static function void check_soft_info(pnf_expect e, bit soft_done, string what);
    pnf_cqe_t cqe = completion_of(e.desc.cid);
    check(cqe.info[SOFT_INFO_BIT] == soft_done, $sformatf("%s: info %08h, soft flag expected %0d", what, cqe.info, soft_done));
  endfunction

  // read-offset writes of one lun: retry steps, center and strobes, then entry 0
  static function void soft_offsets(int unsigned retry_len, int unsigned soft_len, bit soft_loop, output bit [7:0] want[$],
                                     input bit [7:0] strobe_base = 8'h00);
    want.delete();
    for (int k = 1; k <= retry_len; k++) want.push_back(8'(8'hF0 * k));
    if (soft_loop) for (int k = 0; k <= soft_len; k++) want.push_back((k == 0) ? 8'h00 : 8'(strobe_base + k));
    if (retry_len != 0 || soft_loop) want.push_back(SOFT_ENTRY0);
  endfunction

  static function void check_soft_writes(int unsigned ch, int unsigned ce, int unsigned epoch, bit [7:0] want[$],
                                         string what);
    pnf_nand_event_t found[$];
    offset_writes(ch, ce, found);
    check(found.size() == want.size(), $sformatf("%s: %0d read-offset feature writes on the bus, expected %0d", what,
                                                  found.size(), want.size()));
    foreach (found[i]) begin
      if (i >= want.size()) break;
      check(found[i].value[7:0] == want[i] && found[i].epoch == epoch,
            $sformatf("%s: feature write %0d sets offset %02h in epoch %0d, expected %02h in epoch %0d", what, i,
                      found[i].value[7:0], found[i].epoch, want[i], epoch));
    end
  endfunction

  // index of the write that set a strobe offset after the retry steps, or -1
  static function int soft_step_write(int unsigned ch, int unsigned ce, int unsigned retry_len, int unsigned step);
    pnf_nand_event_t found[$];
    offset_writes(ch, ce, found);
    if (found.size() <= retry_len + step) return -1;
    return (found[retry_len + step].value[7:0] == 8'(step)) ? int'(retry_len + step) : -1;
  endfunction

  static task wait_soft_step(int unsigned ch, int unsigned ce, int unsigned retry_len, int unsigned step,
                                string what, int unsigned limit = 400_000);
    longint unsigned start = tb_top.cycle;
    while (soft_step_write(ch, ce, retry_len, step) < 0 && tb_top.cycle - start < limit) clocks(1);
    check(soft_step_write(ch, ce, retry_len, step) >= 0, $sformatf("%s: soft step %0d never wrote its offset", what,
                                                                   step));
  endtask

  // the center read of a slot as the array gives it, descrambled, with the errors that read wrong at
  // the center
  static function void center_slot(pnf_desc_t desc, soft_kind_e kind, int unsigned slot,
                                   output bit [WORD_BITS-1:0] words[WORDS_PER_SLOT]);
    page_t raw;
    bit [23:0] row = row_of(desc.lun, desc.block, desc.page);
    bit [31:0] state = slot_seed(row, slot);
    bit wrong [int unsigned];
    bit marginal [int unsigned];
    raw = tb_top.targets[desc.ch][desc.ce].read_page(desc.lun, row);
    for (int j = 0; j < SLOT_BYTES / 4; j++) begin
      bit [31:0] word = raw[slot * (SLOT_BYTES / 4) + j];
      state = keystream_advance(state);
      if (desc.flags[FLAG_SCRAMBLE]) word ^= state;
      words[j / 8][32 * (j % 8)+:32] = word;
    end
    soft_error_set(kind, slot, wrong, marginal);
    foreach (wrong[j]) begin
      int unsigned b = soft_slot_bit(j);
      words[b / WORD_BITS][b % WORD_BITS] ^= 1'b1;
    end
  endfunction

  // every soft job of the read writes words 0 to 32 of its slot, and a failed slot gets the center read
  static function void check_soft_writes_of_jobs(pnf_desc_t desc, soft_kind_e kinds[SLOTS_PER_PAGE],
                                                 bit [15:0] soft_slots, bit [15:0] fail_map, int first,
                                                 string what);
    bit [15:0] seen = '0;
    foreach (pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i]) begin
      pnf_ldpc_job_pkg::pnf_ldpc_job_record record = pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i];
      bit [MESSAGE_WORDS-1:0] written = '0;
      bit [WORD_BITS-1:0] center [WORDS_PER_SLOT];
      if (record.number < first || record.job.ch != desc.ch || record.job.kind != LDPC_SOFT) continue;
      seen[record.job.slot] = 1'b1;
      check(record.result.fail == fail_map[record.job.slot],
            $sformatf("%s: soft job of slot %0d ended with fail %0d", what, record.job.slot, record.result.fail));
      if (fail_map[record.job.slot]) center_slot(desc, kinds[record.job.slot], record.job.slot, center);
      foreach (record.write_word[n]) begin
        int unsigned w = record.write_word[n];
        if (w < MESSAGE_WORDS) written[w] = 1'b1;
        if (fail_map[record.job.slot] && w < MESSAGE_WORDS && record.write_data[n] != center[w]) begin
          fail($sformatf("%s: failed slot %0d word %0d written with %064h, the center read is %064h", what,
                         record.job.slot, w, record.write_data[n], center[w]));
        end
      end
      check(&written, $sformatf("%s: the soft job of slot %0d wrote message words %09h, expected all 33", what,
                                record.job.slot, written));
    end
    check(seen == soft_slots, $sformatf("%s: soft jobs for slots %04h, expected %04h", what, seen, soft_slots));
  endfunction

  // one read through the soft loop on a channel that runs nothing else
  static task soft_read(pnf_desc_t desc, soft_kind_e kinds[SLOTS_PER_PAGE], bit [15:0] fail_map,
                           int unsigned retry_len, int unsigned soft_len, string what, output pnf_expect e,
                           input bit [7:0] strobe_base = 8'h00);
    bit [15:0] soft_slots = '0;
    bit [7:0] want[$];
    int unsigned epoch = channel_epoch[desc.ch];
    int first;
    foreach (kinds[k]) soft_slots[k] = kinds[k] != SOFT_CLEAN;
    what = $sformatf("%s (ch %0d ce %0d lun %0d block %0d)", what, desc.ch, desc.ce, desc.lun, desc.block);
    ldpc_program(desc, e);
    start_log(desc.ch, desc.ce);
    first = pnf_ldpc_job_pkg::pnf_ldpc_jobs::next_number();
    soft_submit(desc, kinds, e, fail_map, retry_len, soft_len != 0 && soft_slots != 0);
    wait_done(e, 900_000);
    check_soft_info(e, soft_len != 0 && soft_slots != 0, what);
    if (soft_len != 0 && soft_slots != 0) soft_counted(e);
    if (soft_slots != 0) soft_offsets(retry_len, soft_len, soft_len != 0, want, strobe_base);
    if (want.size() != 0) wait_offset_writes(desc.ch, desc.ce, want.size());
    check_soft_writes(desc.ch, desc.ce, epoch, want, what);
    if (want.size() != 0) wait_entry0(desc.ch, desc.ce, desc.lun, what);
    if (soft_len != 0) check_soft_writes_of_jobs(desc, kinds, soft_slots, fail_map, first, what);
    tb_top.targets[desc.ch][desc.ce].log_events = 1'b0;
    clear_errors(desc);
    note($sformatf("%s: status %s, fail map %04h", what, status_name(e.got_status), e.fail_map));
  endtask

  static task soft_finish();
    wait_quiet(200_000);
    check_error_counts();
    check_soft_counts();
    check_ring_idle();
  endtask

  static function void soft_phy_profile(int unsigned ch, int unsigned epoch, pnf_profile_t profile);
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

  // soft bank with shortened read and erase timeouts
  static task soft_channel_timeouts(int unsigned ch, int unsigned retry_len, int unsigned soft_len, bit target,
                                       int unsigned read_timeout, int unsigned erase_timeout);
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    for (int ce = 0; ce < SOFT_CES; ce++) no_suspension(ch, ce);
    soft_bank(ch, retry_len, soft_len, SOFT_MAG_RESET, target);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * TO_READ)), read_timeout);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 20'(4 * TO_ERASE)), erase_timeout);
    profile.timeout[TO_READ] = 24'(read_timeout);
    profile.timeout[TO_ERASE] = 24'(erase_timeout);
    soft_phy_profile(ch, (channel_epoch[ch] + 1) % 256, profile);
    reg_write(ch_reg(ch, CH_COMMIT), 32'h1);
    channel_epoch[ch] = (channel_epoch[ch] + 1) % 256;
    ref_model.read_bank[ch] = channel_epoch[ch] % 2;
  endtask

  // after a die reset stopped a read: entry 0 written after the FFh, and the page reads clean
  static task soft_after_reset(pnf_desc_t desc, string what);
    pnf_nand_event_t found[$];
    pnf_expect e;
    int last_reset = -1;
    wait_entry0(desc.ch, desc.ce, desc.lun, what);
    foreach (tb_top.targets[desc.ch][desc.ce].events[i]) begin
      if (tb_top.targets[desc.ch][desc.ce].events[i].cmd == 8'hFF) last_reset = i;
    end
    offset_writes(desc.ch, desc.ce, found);
    check(last_reset >= 0, $sformatf("%s: no FFh on the bus", what));
    check(found.size() != 0 && found[$].value[7:0] == SOFT_ENTRY0 && last_reset >= 0 &&
          found[$].at > tb_top.targets[desc.ch][desc.ce].events[last_reset].at,
          $sformatf("%s: the last read-offset write is not entry 0 after the die reset", what));
    tb_top.targets[desc.ch][desc.ce].log_events = 1'b0;
    clear_errors(desc);
    desc.opcode = OPC_READ;
    submit(desc, e);
    wait_done(e, 400_000);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: read of the page after the reset ended %s", what,
                                                status_name(e.got_status)));
    check_soft_info(e, 1'b0, what);
  endtask

  // retry jobs of one channel since a job number
  static function int unsigned retry_jobs_since(int unsigned ch, int first);
    int unsigned count = 0;
    foreach (pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i]) begin
      pnf_ldpc_job_pkg::pnf_ldpc_job_record record = pnf_ldpc_job_pkg::pnf_ldpc_jobs::done[i];
      if (record.number >= first && record.job.ch == ch && record.job.kind == LDPC_RETRY) count++;
    end
    return count;
  endfunction

  // a read whose retry loop has ended with failed slots is waiting for the store, or is the owner
  static task wait_retry_jobs(int unsigned ch, int first, int unsigned count, string what, int unsigned limit = 400_000);
    longint unsigned start = tb_top.cycle;
    while (retry_jobs_since(ch, first) < count && tb_top.cycle - start < limit) clocks(16);
    check(retry_jobs_since(ch, first) >= count, $sformatf("%s: %0d retry jobs ended, waited for %0d", what,
                                                           retry_jobs_since(ch, first), count));
  endtask

  // a long soft loop on a channel of its own, so that other channels wait for the store
  static task soft_owner(int unsigned ch, int unsigned block, output pnf_desc_t desc, output pnf_expect e);
    soft_kind_e kinds[SLOTS_PER_PAGE];
    desc = make_desc(OPC_PROGRAM, ch, 0, 0, block, 0, ECC_LDPC, 1'b1);
    ldpc_program(desc, e);
    tb_top.phy_times[ch].t_r = 8000;
    start_log(ch, 0);
    soft_kinds(kinds, 16'hFFFF);
    soft_submit(desc, kinds, e, 16'h0000, 1);
    wait_soft_step(ch, 0, 1, 0, "store owner");
  endtask

  static function bit owner_running(int unsigned ch);
    return soft_step_write(ch, 0, 1, SOFT_LEN_MAX) < 0;
  endfunction

  static task owner_done(int unsigned ch, pnf_desc_t desc, pnf_expect e);
    wait_done(e, 1_500_000);
    check(e.got_status == ST_SUCCESS, $sformatf("store owner on ch %0d ended %s", ch, status_name(e.got_status)));
    check_soft_info(e, 1'b1, "store owner");
    soft_counted(e);
    tb_top.targets[ch][0].log_events = 1'b0;
    clear_errors(desc);
  endtask

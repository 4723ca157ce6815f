  localparam int unsigned OWED_RETRY_PC = 52;
  localparam bit [7:0] OWED_OLD_ENTRY0 = 8'h04;
  localparam bit [7:0] OWED_NEW_ENTRY0 = 8'hA4;
  localparam bit [7:0] OWED_PROBE_ENTRY0 = 8'h5A;
  localparam longint unsigned OWED_FEATURE_BUSY = 2500;
  localparam longint unsigned OWED_RESET_BUSY = 4000;
  localparam int unsigned OWED_RELEASE_CLOCKS = 1000;

  // retry read and restore of feature 89h, as EFh on the whole CE or as D5h with one LUN cycle
  static task owed_retry_program(int unsigned ch, int unsigned first_pc, bit target);
    bit [7:0] command = target ? 8'hEF : 8'hD5;
    logic [31:0] scope = target ? 32'h0000_0100 : 32'h0;
    logic [31:0] words [11];
    words = '{mi(7, {9'd0, !target, 2'd1, READ_OFFSET_FEATURE, command}), mi(5, 28'd4), mi(1, 28'h00),
              mi(2, 28'h000), mi(1, 28'h30), mi(5, 28'd0), mi(4, 28'h100), mi(0, 0),
              mi(7, {9'd0, !target, 2'd2, READ_OFFSET_FEATURE, command}), mi(5, 28'd4), mi(0, 0)};
    foreach (words[i]) reg_write(shadow_reg(ch, BANK_SEQ + 20'(4 * (first_pc + i))), words[i]);
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * EP_RETRY_READ_NUM)), 32'h8000_0000 | scope | first_pc);
    reg_write(shadow_reg(ch, BANK_ENTRY + 20'(4 * EP_RETRY_RESTORE_NUM)), 32'h8000_0000 | scope | (first_pc + 8));
  endtask

  // entry 0 given, entries 1 to 7 at 10h steps, on every lun of CEs 0 to 3
  static task owed_tables(int unsigned ch, bit [7:0] entry0);
    bit [7:0] offsets[$];
    for (int ce = 0; ce < 4; ce++) begin
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, 7);
        offsets[0] = entry0;
        load_retry_table(ch, ce, lun, offsets);
      end
    end
    set_retry_length(ch, 7);
  endtask

  static function string owed_text(bit condition, string yes, string no);
    return condition ? yes : no;
  endfunction

  static function int owed_first_after(const ref pnf_nand_event_t found[$], input longint unsigned at);
    foreach (found[i]) if (found[i].at > at) return i;
    return -1;
  endfunction

  // A read needs six retry steps, and RESET_LUN stops its third. The channel commits while the
  // reset is busy, and from then until after the owed restore the old bank must refuse copies
  // and shadow writes. A write accepted in between would change the entry 0 the restore sends,
  // so the restore's parameter beat is checked against the old bank.
  static task owed_restore_case(int unsigned ch, int unsigned ce, int unsigned lun, bit target, bit in_data_out);
    int unsigned counts[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_READ, ch, ce, lun, 16, 0, 9);
    int unsigned index = 2 * ce + lun;
    int unsigned old_epoch;
    int unsigned old_bank;
    pnf_expect read;
    pnf_expect reset;
    pnf_expect after;
    pnf_nand_event_t found[$];
    longint unsigned beats;
    longint unsigned reset_at = 0;
    longint unsigned restore_at = 0;
    longint unsigned restore_end = 0;
    longint unsigned start;
    int reset_event;
    int restore = -1;
    int unsigned refused = 0;
    int unsigned in_gap = 0;
    int unsigned attempts = 0;
    int unsigned early_reads = 0;
    logic [31:0] status;
    string what = $sformatf("ch %0d ce %0d lun %0d %s-scope restore, reset in step 3 %s", ch, ce, lun,
                            owed_text(target, "target", "LUN"), owed_text(in_data_out, "data-out", "busy time"));

    program_page(ch, ce, lun, 16, 0, 9);
    program_page(ch, ce, lun, 16, 1, 9);
    slot_counts(counts, 6, 16'h0C30, 300);
    inject_retry_errors(desc, counts, 8'h60, 0, 8);
    old_epoch = channel_epoch[ch];
    old_bank = old_epoch % 2;
    tb_top.phy_times[ch].t_r = 5000;
    tb_top.phy_times[ch].t_rst = OWED_RESET_BUSY;
    start_log(ch, ce);

    // stop step 3 in its busy time or in its data-out
    submit(desc, read);
    only(read, ST_ABORTED_BY_RESET);
    wait_offset_writes(ch, ce, 3, 400_000);
    start = tb_top.cycle;
    while (count_events(ch, ce, 8'h30, lun) < 4 && tb_top.cycle - start < 100_000) clocks(1);
    if (in_data_out) begin
      beats = tb_top.data_beats[ch];
      wait_data_beats(ch, beats, 64);
    end
    submit(make_desc(OPC_RESET_LUN, ch, ce, lun), reset);
    submit(make_desc(OPC_READ, ch, ce, lun, 16, 1, 9), after);

    // commit while the reset is busy
    start = tb_top.cycle;
    while (first_event_after(ch, ce, 0, 8'hFF) < 0 && tb_top.cycle - start < 100_000) clocks(1);
    reset_event = first_event_after(ch, ce, 0, 8'hFF);
    if (reset_event < 0) begin
      fail($sformatf("%s: no FFh on the bus", what));
      give_up();
    end
    reset_at = tb_top.targets[ch][ce].events[reset_event].at;
    tb_top.phy_times[ch].t_feat = OWED_FEATURE_BUSY;
    commit_channel(ch);
    hit("commit_during_owed_reset");
    reg_read(ch_reg(ch, CH_STATUS), status);
    check(status[7:0] == 8'(old_epoch + 1) && status[CH_STATUS_SHADOW_BUSY],
          $sformatf("%s: CH_STATUS %08h after the commit, expected epoch %0d and SHADOW_BUSY", what, status,
                    8'(old_epoch + 1)));

    // copies and shadow writes, alternately, until well after the restore's busy time
    start = tb_top.cycle;
    forever begin
      logic [1:0] resp;
      longint unsigned issued = model_now(ch);
      longint unsigned answered;
      bit copy = attempts % 2 == 0;
      if (copy) tb_top.u_axil.write(ch_reg(ch, CH_COPY), 32'h1, resp);
      else tb_top.u_axil.write(shadow_reg(ch, BANK_RETRY + 20'(16'h40 * index)), {24'd0, OWED_PROBE_ENTRY0}, resp);
      answered = model_now(ch);
      attempts++;
      if (restore < 0) begin
        offset_writes(ch, ce, found);
        restore = owed_first_after(found, reset_at);
        if (restore >= 0) begin
          restore_at = found[restore].at;
          restore_end = restore_at + OWED_FEATURE_BUSY;
        end
      end
      if (restore < 0 || answered < restore_end) begin
        check(resp == RESP_SLVERR, $sformatf("%s: %s answered %0d at %0d, before the restore had ended (%s)", what,
                                             owed_text(copy, "CH_COPY", "a shadow retry write"), resp, answered,
                                             owed_text(restore < 0, "not yet sent", $sformatf("busy until %0d", restore_end))));
        if (resp == RESP_SLVERR) refused++;
        if (restore < 0 && issued > reset_at + OWED_RESET_BUSY) in_gap++;
      end
      if (restore >= 0 && issued > restore_end + OWED_RELEASE_CLOCKS) break;
      if (tb_top.cycle - start > 200_000) begin
        fail($sformatf("%s: no restore within 200,000 clocks of the commit", what));
        break;
      end
      clocks(2);
    end
    note($sformatf("%s: %0d copies and shadow writes refused, %0d of them between the reset's busy end and the restore",
                   what, refused, in_gap));
    if (in_gap != 0) hit("bank_probe_between_reset_and_restore");

    // the old bank is free once the restore has ended
    start = tb_top.cycle;
    do begin
      reg_read(ch_reg(ch, CH_STATUS), status);
      if (!status[CH_STATUS_SHADOW_BUSY]) break;
      clocks(16);
    end while (tb_top.cycle - start < 20_000);
    check(!status[CH_STATUS_SHADOW_BUSY], $sformatf("%s: SHADOW_BUSY still set %0d clocks after the restore", what,
                                                   OWED_RELEASE_CLOCKS + 20_000));
    reg_write(ch_reg(ch, CH_COPY), 32'h1);
    reg_write(shadow_reg(ch, BANK_RETRY + 20'(16'h40 * index)), {24'd0, OWED_PROBE_ENTRY0});
    reg_expect(shadow_reg(ch, BANK_RETRY + 20'(16'h40 * index)), {24'd0, OWED_PROBE_ENTRY0}, 32'hFF,
               "shadow retry entry 0 after the restore");
    reg_expect(shadow_reg(ch, BANK_RETRY + 20'(16'h40 * index + 4)),
               {24'd0, ref_model.retry_offset[ch][(old_epoch + 1) % 2][index][1]}, 32'hFF,
               "shadow retry entry 1 copied from the active bank");
    wait_done(reset, 200_000);
    wait_done(read, 200_000);
    wait_done(after, 200_000);
    clear_errors(desc);

    // steps 1 to 3 of the old bank, the FFh, then exactly one restore of the old entry 0
    offset_writes(ch, ce, found);
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t event_record = tb_top.targets[ch][ce].events[i];
      if (event_record.cmd == 8'h30 && event_record.lun == lun && event_record.at < reset_at) early_reads++;
    end
    check(early_reads == 4, $sformatf("%s: %0d array reads before the FFh, expected the first read and three steps", what,
                                      early_reads));
    for (int k = 0; k < found.size(); k++) begin
      pnf_nand_event_t write_event = found[k];
      bit ahead = write_event.at < reset_at;
      bit [7:0] want = ahead ? ref_model.retry_offset[ch][old_bank][index][k + 1] : OWED_OLD_ENTRY0;
      check(write_event.cmd == (target ? 8'hEF : 8'hD5) && write_event.lun == (target ? -1 : int'(lun)),
            $sformatf("%s: feature write %0d is %02hh to lun %0d", what, k, write_event.cmd, write_event.lun));
      check(write_event.value[7:0] == want && write_event.epoch == 8'(old_epoch),
            $sformatf("%s: feature write %0d sets offset %02h in epoch %0d, expected %02h in epoch %0d", what, k,
                      write_event.value[7:0], write_event.epoch, want, 8'(old_epoch)));
      if (!ahead) begin
        int next_read = first_event_after(ch, ce, reset_at, 8'h30);
        check(next_read < 0 || write_event.at < tb_top.targets[ch][ce].events[next_read].at,
              $sformatf("%s: an array read went out after the FFh before the restore", what));
      end
    end
    check(found.size() == 4 && found[3].at > reset_at,
          $sformatf("%s: %0d read-offset writes, expected three steps before the FFh and one restore after it", what,
                    found.size()));
    check(OWED_OLD_ENTRY0 != OWED_NEW_ENTRY0 &&
          ref_model.retry_offset[ch][(old_epoch + 1) % 2][index][0] == OWED_NEW_ENTRY0,
          $sformatf("%s: the banks' entries 0 are not told apart", what));
    hit($sformatf("owed_restore_%s", owed_text(target, "target", "lun")));
    tb_top.targets[ch][ce].log_events = 1'b0;
    tb_top.phy_times[ch].t_r = 1000;
    tb_top.phy_times[ch].t_feat = 200;
    tb_top.phy_times[ch].t_rst = 1000;
  endtask

  static task test_owed_restore();
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    read_epochs();

    // the read's bank, then the bank the commit makes active
    for (int ch = 0; ch < 4; ch++) begin
      bit target = ch % 2 == 0;
      for (int ce = 0; ce < 4; ce++) no_suspension(ch, ce);
      owed_retry_program(ch, OWED_RETRY_PC, target);
      owed_tables(ch, OWED_OLD_ENTRY0);
      commit_channel(ch);
      owed_retry_program(ch, OWED_RETRY_PC, target);
      owed_tables(ch, OWED_NEW_ENTRY0);
    end

    fork
      owed_restore_case(0, 1, 0, 1'b1, 1'b0);
      owed_restore_case(1, 1, 1, 1'b0, 1'b0);
      owed_restore_case(2, 2, 0, 1'b1, 1'b1);
      owed_restore_case(3, 2, 1, 1'b0, 1'b1);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

  localparam int unsigned CLOSURE_OFFLINE_COMMANDS = 40;

  static bus_log closure_logs [NUM_CH];

  static task closure_start_log(int unsigned ch);
    closure_logs[ch] = new();
    closure_logs[ch].ch = ch;
    fork
      watch_bus(closure_logs[ch]);
    join_none
  endtask

  static function int closure_find(int unsigned ch, int from, pnf_cyc_type_e kind, int unsigned ce, bit [7:0] value);
    for (int i = from; i < closure_logs[ch].cycles.size(); i++) begin
      bus_cycle_t c = closure_logs[ch].cycles[i];
      if (c.kind == kind && c.ce == ce && (kind inside {CYC_DIN, CYC_DOUT, CYC_STAT} || c.value == value)) return i;
    end
    return -1;
  endfunction

  // CR-1: an erase of lun 0 and a target-scope READ_ID of lun 1 reach the scheduler in
  // neighbouring clocks, in either order and with up to three READ_STATUS commands of other CEs
  // between them. The NAND model counts a 90h that reaches the erasing lun.
  static task closure_mate_read_id(int unsigned ch, int unsigned ce, int unsigned rounds);
    int unsigned id_first_rounds = 0;
    int unsigned erase_first_rounds = 0;
    tb_top.phy_times[ch].t_bers = 2500;
    for (int unsigned r = 0; r < rounds; r++) begin
      pnf_expect erase_entry;
      pnf_expect id_entry;
      pnf_expect fillers[$];
      pnf_expect e;
      int unsigned busy_before = tb_top.busy_errors[ch];
      bit id_first = r % 2 == 1;
      int from = closure_logs[ch].cycles.size();
      int id_at;
      int erase_at;
      string what = $sformatf("ch %0d ce %0d round %0d (%s first, %0d between)", ch, ce, r,
                              owed_text(id_first, "READ_ID", "erase"), (r / 2) % 4);

      doorbell_holds++;
      if (id_first) submit(make_desc(OPC_READ_ID, ch, ce, 1), id_entry, null, 0, 1'b0);
      else submit(make_desc(OPC_ERASE, ch, ce, 0, 200 + r), erase_entry, null, 0, 1'b0);
      for (int k = 0; k < (r / 2) % 4; k++) begin
        submit(make_desc(OPC_READ_STATUS, ch, (ce + 1 + k) % NUM_CE, k % 2), e, null, 0, 1'b0);
        fillers.push_back(e);
      end
      if (id_first) submit(make_desc(OPC_ERASE, ch, ce, 0, 200 + r), erase_entry, null, 0, 1'b0);
      else submit(make_desc(OPC_READ_ID, ch, ce, 1), id_entry, null, 0, 1'b0);
      doorbell_holds--;
      doorbell();
      wait_done(erase_entry, 100_000);
      wait_done(id_entry, 100_000);
      foreach (fillers[i]) wait_done(fillers[i], 100_000);
      clocks(2);

      check(tb_top.busy_errors[ch] == busy_before, $sformatf("%s: a command reached a busy lun", what));
      id_at = closure_find(ch, from, CYC_CMD, ce, 8'h90);
      erase_at = closure_find(ch, from, CYC_CMD, ce, 8'h60);
      check(id_at >= 0 && erase_at >= 0, $sformatf("%s: 90h or 60h missing on the bus", what));
      if (id_at >= 0 && erase_at >= 0) begin
        if (id_at < erase_at) begin
          id_first_rounds++;
          check(closure_find(ch, id_at, CYC_DOUT, ce, 0) >= 0 && closure_find(ch, id_at, CYC_DOUT, ce, 0) < erase_at,
                $sformatf("%s: the erase began before the READ_ID had read its ID bytes", what));
        end else begin
          erase_first_rounds++;
          check(closure_find(ch, erase_at, CYC_STAT, ce, 0) >= 0 && closure_find(ch, erase_at, CYC_STAT, ce, 0) < id_at,
                $sformatf("%s: 90h went out before the erase's status read", what));
        end
      end
    end
    note($sformatf("ch %0d ce %0d: READ_ID ahead of the erase in %0d rounds, behind it in %0d", ch, ce,
                   id_first_rounds, erase_first_rounds));
    hit("cr1_read_id_beside_erase");
    tb_top.phy_times[ch].t_bers = 3000;
  endtask

  // CR-1: a read in a 40,000-clock busy time holds one buffer of the channel, and two reads of
  // other CEs then arrive together for the other. Each must run whole before the other starts.
  static task closure_last_buffer(int unsigned ch, int unsigned rounds);
    for (int unsigned r = 0; r < rounds; r++) begin
      program_page(ch, 1, 0, 21, r, 9, r % 2);
      program_page(ch, 2, 1, 22, r, 9);
    end
    program_page(ch, 0, 0, 20, 0, 9);
    for (int unsigned r = 0; r < rounds; r++) begin
      pnf_expect holder;
      pnf_expect reads[2];
      int from;
      int starts[2];
      int first;
      string what = $sformatf("ch %0d last buffer round %0d", ch, r);

      tb_top.phy_times[ch].t_r = 40_000;
      submit(make_desc(OPC_READ, ch, 0, 0, 20, 0, 9), holder);
      wait_lun_kind(ch, 0, 0, KIND_READ);
      tb_top.phy_times[ch].t_r = 1000;
      from = closure_logs[ch].cycles.size();
      if (r % 2 == 0) begin
        doorbell_holds++;
        submit(make_desc(OPC_READ, ch, 1, 0, 21, r, 9, r % 2), reads[0], null, 0, 1'b0);
        submit(make_desc(OPC_READ, ch, 2, 1, 22, r, 9), reads[1], null, 0, 1'b0);
        doorbell_holds--;
        doorbell();
      end else begin
        submit(make_desc(OPC_READ, ch, 2, 1, 22, r, 9), reads[1]);
        clocks(r);
        submit(make_desc(OPC_READ, ch, 1, 0, 21, r, 9, r % 2), reads[0]);
      end
      wait_done(reads[0], 100_000);
      wait_done(reads[1], 100_000);
      check(!holder.completed, $sformatf("%s: the holding read completed before the two reads", what));
      wait_done(holder, 100_000);

      starts[0] = closure_find(ch, from, CYC_CMD, 1, 8'h00);
      starts[1] = closure_find(ch, from, CYC_CMD, 2, 8'h00);
      check(starts[0] >= 0 && starts[1] >= 0, $sformatf("%s: a read's 00h is missing on the bus", what));
      if (starts[0] >= 0 && starts[1] >= 0) begin
        first = starts[0] < starts[1] ? 0 : 1;
        check(closure_find(ch, starts[1 - first], CYC_DOUT, 1 + first, 0) < 0,
              $sformatf("%s: the read on ce %0d started while the read on ce %0d still had data to move", what,
                        2 - first, 1 + first));
      end
    end
    hit("cr1_two_reads_one_buffer");
  endtask

  // CR-3: forty erases, reads, READ_STATUS and READ_ID commands on every lun of a channel with
  // short busy times, so that picks keep committing when the channel goes offline. Every command
  // that reached the array must have completed with its own status, never ABORTED.
  static task closure_offline(int unsigned ch, int unsigned rounds);
    int unsigned delays [3] = '{0, 300, 900};
    for (int ce = 0; ce < 2; ce++) begin
      for (int lun = 0; lun < 2; lun++) program_page(ch, ce, lun, 40, 0, 9);
    end
    tb_top.phy_times[ch].t_r = 600;
    tb_top.phy_times[ch].t_bers = 800;
    for (int unsigned r = 0; r < rounds; r++) begin
      pnf_expect queued[$];
      pnf_expect e;
      int unsigned first_slot = sq_tail;
      int unsigned ids_before [NUM_CE];
      int unsigned arrays [16];
      int unsigned ids [NUM_CE];
      int unsigned aborted = 0;
      int unsigned ran = 0;
      longint unsigned offline_at;
      string what = $sformatf("ch %0d offline round %0d", ch, r);

      for (int ce = 0; ce < NUM_CE; ce++) begin
        start_log(ch, ce);
        ids_before[ce] = tb_top.targets[ch][ce].cmd_count[8'h90];
        ids[ce] = 0;
      end
      foreach (arrays[g]) arrays[g] = 0;
      for (int n = 0; n < CLOSURE_OFFLINE_COMMANDS; n++) begin
        int unsigned ce = n % NUM_CE;
        int unsigned lun = (n / NUM_CE) % 2;
        case (n % 5)
          0, 2: submit(make_desc(OPC_ERASE, ch, ce, lun, 400 + 64 * r + n), e, null, 0, 1'b0);
          1: begin
            submit(make_desc(OPC_READ_STATUS, ch, ce, lun), e, null, 0, 1'b0);
            e.info_mask = 32'hFFFF_FFBE;
          end
          3: submit(make_desc(OPC_READ_ID, ch, ce, lun), e, null, 0, 1'b0);
          default: submit(make_desc(OPC_READ, ch, n % 2, (n / 2) % 2, 40, 0, 9), e, null, 0, 1'b0);
        endcase
        e.allow(ST_ABORTED);
        queued.push_back(e);
      end
      doorbell();
      wait_fetched(first_slot, queued[$].desc.cid);
      clocks(delays[r % 3]);
      reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF01);
      ref_model.offline[ch] = 1'b1;
      offline_at = tb_top.cycle;
      hit("offline_while_picks_commit");
      wait_sweep_done(ch);
      foreach (queued[i]) wait_done(queued[i], 200_000);

      // array commands and 90h per lun against the commands that were not aborted
      for (int ce = 0; ce < NUM_CE; ce++) begin
        foreach (tb_top.targets[ch][ce].events[i]) begin
          pnf_nand_event_t event_record = tb_top.targets[ch][ce].events[i];
          if (event_record.cmd inside {8'h30, 8'hD0} && event_record.lun >= 0) arrays[2 * ce + event_record.lun]++;
        end
        ids[ce] = tb_top.targets[ch][ce].cmd_count[8'h90] - ids_before[ce];
      end
      foreach (queued[i]) begin
        pnf_desc_t d = queued[i].desc;
        if (queued[i].got_status == ST_ABORTED) begin
          aborted++;
          continue;
        end
        if (queued[i].completed_cycle > offline_at) ran++;
        if (d.opcode inside {OPC_READ, OPC_ERASE}) begin
          if (arrays[2 * d.ce + d.lun] == 0) fail($sformatf("%s: cid %0d (opcode %0d ce %0d lun %0d) completed %s without its array command",
                                                       what, d.cid, d.opcode, d.ce, d.lun, status_name(queued[i].got_status)));
          else arrays[2 * d.ce + d.lun]--;
        end
        if (d.opcode == OPC_READ_ID) begin
          if (ids[d.ce] == 0) fail($sformatf("%s: READ_ID cid %0d of ce %0d completed without a 90h", what, d.cid, d.ce));
          else ids[d.ce]--;
        end
      end
      foreach (arrays[g]) begin
        check(arrays[g] == 0, $sformatf("%s: %0d array commands on ce %0d lun %0d for commands that completed ABORTED",
                                        what, arrays[g], g / 2, g % 2));
      end
      foreach (ids[ce]) begin
        check(ids[ce] == 0, $sformatf("%s: %0d 90h on ce %0d for READ_ID commands that completed ABORTED", what, ids[ce],
                                      ce));
      end
      note($sformatf("%s: offline %0d clocks after intake, %0d aborted, %0d completed after the offline write", what,
                     delays[r % 3], aborted, ran));
      check(aborted != 0, $sformatf("%s: nothing was left to abort", what));

      reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF00);
      ref_model.offline[ch] = 1'b0;
      for (int ce = 0; ce < NUM_CE; ce++) tb_top.targets[ch][ce].log_events = 1'b0;
    end
    tb_top.phy_times[ch].t_r = 1000;
    tb_top.phy_times[ch].t_bers = 3000;
    hit("cr3_offline_rounds");
  endtask

  static task test_closure_picks();
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    bring_up();
    for (int ch = 0; ch < NUM_CH; ch++) closure_start_log(ch);
    fork
      closure_mate_read_id(0, 2, 16);
      closure_mate_read_id(1, 5, 16);
      closure_last_buffer(2, 4);
      closure_last_buffer(3, 4);
      closure_offline(4, 3);
      closure_offline(5, 3);
    join
    foreach (closure_logs[ch]) closure_logs[ch].stop = 1'b1;
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

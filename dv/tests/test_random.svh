  // a page the random test has programmed, with the flags it must be read with
  typedef struct {
    pnf_desc_t desc;
  } written_t;

  static written_t written[$];
  static int unsigned next_page [longint unsigned];
  static bit commit_stop;

  static function pnf_desc_t random_target(pnf_opcode_e opcode, int unsigned ch);
    int unsigned ce = $urandom_range(3);
    int unsigned lun = $urandom_range(1);
    int unsigned block = 200 + $urandom_range(5);
    return make_desc(opcode, ch, ce, lun, block, 0, 1 + $urandom_range(8), $urandom_range(1));
  endfunction

  // one random command on channel ch
  static task random_command(int unsigned ch, int unsigned number);
    pnf_expect e;
    pnf_desc_t desc;
    int unsigned pick = $urandom_range(99);
    int unsigned sg = ($urandom_range(2) == 0) ? 1 + $urandom_range(31) : 0;

    if (pick < 35 && written.size() != 0) begin
      // read back a page this test programmed
      written_t w = written[$urandom_range(written.size() - 1)];
      desc = w.desc;
      desc.ch = w.desc.ch;
      desc.opcode = OPC_READ;
      desc.cid = 0;
      desc.flags[FLAG_SG] = 1'b0;
      desc.sg_count = 0;
      desc.data_ptr = 0;
      desc.meta_ptr = 0;
      submit(desc, e, null, sg);
    end else if (pick < 70) begin
      // program the next page of a block, sometimes with bit errors, failures or a hang
      longint unsigned key;
      int unsigned choice = $urandom_range(99);
      desc = random_target(OPC_PROGRAM, ch);
      key = pnf_ref_model::block_key(desc);
      if (!next_page.exists(key)) next_page[key] = 0;
      desc.page = next_page[key]++;
      if (desc.page > 255) desc.page = $urandom_range(255);
      if (choice < 25) begin
        int unsigned counts[SLOTS_PER_PAGE];
        int unsigned t = T_STEP * desc.t_level;
        foreach (counts[k]) counts[k] = $urandom_range(t);
        if (choice < 4) counts[$urandom_range(15)] = t + 1 + $urandom_range(7);
        inject_errors(desc, counts);
      end else if (choice < 29) begin
        tb_top.targets[desc.ch][desc.ce].fail_program(desc.lun, row_of(desc.lun, desc.block, desc.page));
        ref_model.fault_at(pnf_ref_model::page_key(desc)).program_fail = 1'b1;
      end
      submit(desc, e, null, sg);
      written.push_back('{desc: e.desc});
    end else if (pick < 74) begin
      // erase, sometimes failing, then a read to another block of the lun once the erase is busy
      pnf_desc_t read_desc;
      longint unsigned start;
      desc = random_target(OPC_ERASE, ch);
      if ($urandom_range(3) == 0) begin
        tb_top.targets[desc.ch][desc.ce].fail_erase(desc.lun, row_of(desc.lun, desc.block, 0));
        ref_model.fault_at(pnf_ref_model::block_key(desc)).erase_fail = 1'b1;
      end
      next_page.delete(pnf_ref_model::block_key(desc));
      submit(desc, e);

      read_desc = random_target(OPC_READ, ch);
      read_desc.ce = desc.ce;
      read_desc.lun = desc.lun;
      read_desc.block = 300 + $urandom_range(1);
      read_desc.page = $urandom_range(3);
      foreach (written[i]) begin
        if (written[i].desc.ch == ch && written[i].desc.ce == desc.ce && written[i].desc.lun == desc.lun
            && written[i].desc.block != desc.block) begin
          read_desc = written[i].desc;
          read_desc.opcode = OPC_READ;
          read_desc.cid = 0;
          read_desc.flags[FLAG_SG] = 1'b0;
          read_desc.sg_count = 0;
          read_desc.data_ptr = 0;
          read_desc.meta_ptr = 0;
        end
      end
      start = tb_top.cycle;
      while (tb_top.targets[ch][desc.ce].lun[desc.lun].kind != KIND_ERASE && tb_top.cycle - start < 20_000) clocks(16);
      clocks($urandom_range(1000));
      submit(read_desc, e, null, sg);
    end else if (pick < 80) begin
      // a page of the random initial array
      desc = random_target(OPC_READ, ch);
      desc.block = 300 + $urandom_range(1);
      desc.page = $urandom_range(3);
      submit(desc, e, null, sg);
    end else if (pick < 86) begin
      submit(random_target(OPC_READ_STATUS, ch), e);
      e.info_mask = 32'hFFFF_FFBE;
    end else if (pick < 90) begin
      submit(random_target(OPC_READ_ID, ch), e);
    end else if (pick < 95) begin
      // malformed descriptors
      desc = random_target(OPC_READ, ch);
      case ($urandom_range(4))
        0: desc.opcode = 8'h00 + 8'($urandom_range(1)) * 8'h08;
        1: desc.t_level = ($urandom_range(1) == 0) ? 0 : 10 + $urandom_range(5);
        2: desc.meta_ptr = buffer_of(next_cid) + META_OFFSET + 8;
        3: begin
          desc.flags[FLAG_SG] = 1'b1;
          desc.sg_count = ($urandom_range(1) == 0) ? 0 : 33 + $urandom_range(200);
          desc.data_ptr = buffer_of(next_cid) + SG_LIST_OFFSET;
        end
        default: begin
          desc.opcode = OPC_PROGRAM;
          desc.data_ptr = buffer_of(next_cid) + 16;
        end
      endcase
      submit(desc, e);
    end else begin
      // a read through an SG list whose lengths do not add up
      pnf_segment_t segments[$];
      desc = random_target(OPC_READ, ch);
      desc.flags[FLAG_SG] = 1'b1;
      desc.sg_count = 2;
      desc.data_ptr = SEGMENT_BASE - 64'h1000 * (1 + ch);
      segments.push_back('{addr: SEGMENT_BASE - 64'h10_0000 * (1 + ch), length: 8192});
      segments.push_back('{addr: SEGMENT_BASE - 64'h10_0000 * (1 + ch) + 64'h8000, length: 4096 + 32 * $urandom_range(1)});
      write_sg_list(desc.data_ptr, segments);
      submit(desc, e, null, 0);
    end
  endtask

  // random raw pages in blocks 300 and 301
  static function void random_array();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < 4; ce++) begin
        for (int lun = 0; lun < 2; lun++) begin
          for (int block = 300; block < 302; block++) begin
            for (int page = 0; page < 4; page++) begin
              page_t raw = new[PAGE_ARRAY_BYTES / 4];
              foreach (raw[i]) raw[i] = $urandom();
              tb_top.targets[ch][ce].write_page(lun, row_of(lun, block, page), raw);
            end
          end
        end
      end
    end
  endfunction

  static task random_traffic(int unsigned commands);
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            for (int n = 0; n < commands; n++) begin
              random_command(channel, n);
              clocks($urandom_range(400));
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // busy timeouts with a shortened timeout in a committed bank
  static task timeout_phase(int unsigned ch);
    pnf_expect e;
    pnf_desc_t desc;
    logic [31:0] status;
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();

    reg_write(ch_reg(ch, CH_COPY), 1);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 4 * TO_READ), 30_000);
    reg_write(shadow_reg(ch, BANK_TIMEOUT + 4 * TO_PROGRAM), 30_000);
    reg_read(ch_reg(ch, CH_STATUS), status);
    profile.timeout[TO_READ] = 30_000;
    profile.timeout[TO_PROGRAM] = 30_000;
    case (ch)
      5: tb_top.g_ch[5].u_phy.set_profile(status[7:0] + 1, profile);
      default: ;
    endcase
    reg_write(ch_reg(ch, CH_COMMIT), 1);
    reg_expect(ch_reg(ch, CH_STATUS), status[7:0] + 1, 32'hFF, "CH_STATUS.EPOCH after a commit");

    // a read that hangs, then the same page again
    desc = make_desc(OPC_PROGRAM, ch, 6, 0, 400, 0, 9, 1'b1);
    submit(desc, e);
    wait_done(e);
    tb_top.targets[ch][6].hang_next(0, KIND_READ);
    desc.opcode = OPC_READ;
    submit(desc, e);
    e.status_mask = '0;
    e.allow(ST_TIMEOUT);
    e.resolve_at_completion = 1'b0;
    wait_done(e, 200_000);
    submit(desc, e);
    wait_done(e, 200_000);

    // a program that hangs
    tb_top.targets[ch][6].hang_next(1, KIND_PROGRAM);
    desc = make_desc(OPC_PROGRAM, ch, 6, 1, 401, 0, 9, 1'b0);
    submit(desc, e);
    e.status_mask = '0;
    e.allow(ST_TIMEOUT);
    wait_done(e, 200_000);
  endtask

  // program and erase on a write-protected channel
  static task write_protect_phase(int unsigned ch);
    pnf_expect e;
    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF02);
    ref_model.write_protect[ch] = 1'b1;
    clocks(4);
    submit(make_desc(OPC_PROGRAM, ch, 7, 1, 500, 0, 9), e);
    wait_done(e);
    submit(make_desc(OPC_ERASE, ch, 7, 1, 500), e);
    wait_done(e);
    submit(make_desc(OPC_READ_STATUS, ch, 7, 1), e);
    e.info_mask = 32'hFFFF_FFFE;
    wait_done(e);
    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF00);
    ref_model.write_protect[ch] = 1'b0;
    clocks(4);
    submit(make_desc(OPC_PROGRAM, ch, 7, 1, 500, 0, 9), e);
    wait_done(e);
  endtask

  // random suspend limits on the luns the random traffic uses
  static task random_limits();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < 4; ce++) begin
        for (int lun = 0; lun < 2; lun++) begin
          if ($urandom_range(1) == 0) set_lun_limits(ch, ce, lun, $urandom_range(7), $urandom_range(3), 1 + $urandom_range(7));
        end
      end
    end
  endtask

  static function int unsigned suspensions_seen();
    int unsigned total = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int ce = 0; ce < NUM_CE; ce++) begin
        for (int lun = 0; lun < 2; lun++) total += tb_top.targets[ch][ce].lun[lun].ops_done[KIND_SUSPEND];
      end
    end
    return total;
  endfunction

  static task test_random();
    int unsigned commands = 14;
    void'($value$plusargs("COMMANDS=%d", commands));
    hold_reset();
    set_nand_times(1500, 2500, 5000);
    random_array();
    host_mem.backpressure(30, 4, 60);
    host_mem.reorder = 1'b1;
    fresh_state();
    tag_order_start();
    wait_init();
    ring_setup(48, 12);
    start_poller();
    for (int ch = 0; ch < NUM_CH; ch++) load_suspend_programs(ch);
    random_limits();
    commit_stop = 1'b0;
    fork
      commit_loop();
      begin
        random_traffic(commands);
        commit_stop = 1'b1;
      end
    join
    wait_quiet(400_000);
    fork
      timeout_phase(5);
      write_protect_phase(3);
      die_reset_phase(1);
      feature_phase(2);
      offline_phase(6);
      host_error_phase(4);
    join
    random_traffic(4);
    wait_quiet(400_000);
    tag_wrap_phase(7);
    check_ring_idle();
    check_error_counts();
    note($sformatf("%0d suspensions took effect", suspensions_seen()));
    if (suspensions_seen() != 0) hit("suspend_in_random");
    check(suspensions_seen() != 0, "the random traffic suspended at least one erase or program");
  endtask

  // RESET_LUN on a CE whose other lun is programming, with reads queued behind it
  static task die_reset_phase(int unsigned ch);
    pnf_expect known;
    pnf_expect long_program;
    pnf_expect reset_entry;
    pnf_expect reads[$];
    pnf_expect e;
    // the reads must stay queued behind the program, not run in a suspension
    set_lun_limits(ch, 4, 1, 0, 2);
    submit(make_desc(OPC_PROGRAM, ch, 4, 1, 600, 0, 9), known);
    wait_done(known);
    tb_top.phy_times[ch].t_prog = 60_000;
    submit(make_desc(OPC_PROGRAM, ch, 4, 1, 601, 0, 9), long_program);
    long_program.status_mask = '0;
    long_program.allow(ST_ABORTED_BY_RESET);
    for (int n = 0; n < 3; n++) begin
      submit(make_desc(OPC_READ, ch, 4, 1, 600, 0, 9), e);
      reads.push_back(e);
    end
    clocks(15_000);
    submit(make_desc(OPC_RESET_LUN, ch, 4, 0), reset_entry);
    wait_done(reset_entry, 100_000);
    wait_done(long_program, 100_000);

    foreach (reads[i]) wait_done(reads[i], 100_000);
    tb_top.phy_times[ch].t_prog = 2500;
  endtask

  // set features moves the read offset of the nand model
  static task feature_phase(int unsigned ch);
    pnf_expect program_entry;
    pnf_expect e;
    pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, 5, 0, 610, 3, 9);
    pnf_nand_error_spec spec = new(150);
    submit(desc, program_entry);
    wait_done(program_entry);
    spec.right_offset = 8'h05;
    tb_top.targets[ch][5].set_errors(0, row_of(0, 610, 3), spec);
    desc.opcode = OPC_READ;
    submit(desc, e);
    e.status_mask = '0;
    e.allow(ST_UNCORRECTABLE);
    e.resolve_at_completion = 1'b0;
    wait_done(e);
    desc = make_desc(OPC_SET_FEATURE, ch, 5, 0);
    desc.feat_addr = 8'h89;
    desc.feat_param = 32'h05;
    submit(desc, e);
    wait_done(e);
    desc = make_desc(OPC_READ, ch, 5, 0, 610, 3, 9);
    submit(desc, e);
    wait_done(e);
    desc = make_desc(OPC_SET_FEATURE, ch, 5, 1);
    desc.feat_addr = 8'h89;
    desc.feat_param = 32'h00;
    submit(desc, e);
    wait_done(e);
  endtask

  // forty commands queued, then the channel goes offline
  static task offline_phase(int unsigned ch);
    pnf_expect queued[$];
    pnf_expect e;
    for (int n = 0; n < 40; n++) begin
      pnf_desc_t desc = make_desc((n % 3 == 0) ? OPC_PROGRAM : OPC_READ, ch, n % 4, (n / 4) % 2, 620 + n % 2, n / 3, 9);
      submit(desc, e, null, 0, n == 39);
      e.allow(ST_ABORTED);
      queued.push_back(e);
    end
    clocks(3000);
    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF01);
    ref_model.offline[ch] = 1'b1;
    foreach (queued[i]) wait_done(queued[i], 300_000);
    check(status_count[ST_ABORTED] != 0, $sformatf("ch %0d: queued commands complete ABORTED when the channel goes offline", ch));
    reg_expect(ch_reg(ch, CH_STATUS), 32'h100, 32'h900, "CH_STATUS.OFFLINE set and SWEEP_BUSY clear");
    submit(make_desc(OPC_READ_ID, ch, 0, 0), e);
    wait_done(e);
    reg_write(ch_reg(ch, CH_CTRL), 32'h0000_FF00);
    ref_model.offline[ch] = 1'b0;
    submit(make_desc(OPC_READ_ID, ch, 0, 0), e);
    wait_done(e);
  endtask

  // an erase held while more than 256 commands pass it, so every tag is handed out again
  static task tag_wrap_phase(int unsigned ch);
    pnf_expect held;
    pnf_expect e;
    longint unsigned last_submit;
    tb_top.phy_times[ch].t_bers = 60_000;

    // luns whose last program or erase of the random traffic failed
    for (int c = 0; c < NUM_CH; c++) begin
      for (int ce = 0; ce < 4; ce++) begin
        bit [7:0] value;
        if (c == ch) continue;
        value = tb_top.targets[c][ce].status_byte(0, model_now(c));
        if (value[0]) begin
          note($sformatf("ch %0d ce %0d lun 0 reports FAIL from its last %s before the tag wrap", c, ce,
                         tb_top.targets[c][ce].lun[0].effect_kind == KIND_ERASE ? "erase" : "program"));
        end
      end
    end

    submit(make_desc(OPC_ERASE, ch, 0, 0, 700), held);
    for (int n = 0; n < NUM_TAGS + 16; n++) begin
      submit(make_desc(OPC_READ_STATUS, (ch + 1 + n % (NUM_CH - 1)) % NUM_CH, (n / NUM_CH) % 4, 0), e);
      e.info_mask = 32'hFFFF_FFFE;
    end
    last_submit = tb_top.cycle;
    wait_done(held, 200_000);
    wait_quiet(100_000);
    if (held.completed && held.completed_cycle > last_submit) hit("tag_wrap_held");
    note($sformatf("ch %0d: the held erase ended %0d clocks after the last of %0d commands was submitted", ch,
                   longint'(held.completed_cycle) - longint'(last_submit), NUM_TAGS + 16));
    tb_top.phy_times[ch].t_bers = 5000;
  endtask

  // copy and commit an unchanged bank on channel 0 while traffic runs
  static task commit_loop();
    int unsigned commits = 0;
    int unsigned refusals = 0;
    while (!commit_stop) begin
      logic [31:0] status;
      clocks(3000 + $urandom_range(6000));
      reg_read(ch_reg(0, CH_STATUS), status);
      if (status[CH_STATUS_SHADOW_BUSY]) begin
        // the bank can drain between the status read and the copy, so OKAY is also right
        logic [1:0] resp;
        tb_top.u_axil.write(ch_reg(0, CH_COPY), 1, resp);
        if (resp == 2'b10) begin
          reg_expect(ch_reg(0, CH_STATUS), status[7:0], 32'hFF, "CH_STATUS.EPOCH after a refused copy");
          refusals++;
        end else begin
          check(resp == 2'b00, $sformatf("CH_COPY responded %0d", resp));
        end
      end else begin
        tb_top.g_ch[0].u_phy.set_profile(8'(status[7:0] + 1), pnf_seq_default_pkg::default_profile());
        reg_write(ch_reg(0, CH_COPY), 1);
        reg_write(ch_reg(0, CH_COMMIT), 1);
        reg_expect(ch_reg(0, CH_STATUS), 8'(status[7:0] + 1), 32'hFF, "CH_STATUS.EPOCH after a commit");
        commits++;
      end
    end
    note($sformatf("channel 0: %0d commits and %0d refused under traffic", commits, refusals));
    if (commits != 0) hit("commit_under_traffic");
    if (refusals != 0) hit("commit_refused_busy");
  endtask

  // error responses on a program's data and on a read's data writes
  static task host_error_phase(int unsigned ch);
    localparam longint unsigned ERROR_BASE = 64'h0000_0007_0000_0000;
    pnf_expect e;
    pnf_desc_t desc;
    host_mem.add_error_range(ERROR_BASE, ERROR_BASE + 64'hFFFF);
    desc = make_desc(OPC_PROGRAM, ch, 3, 0, 630, 0, 9);
    submit(desc, e);
    wait_done(e);
    desc.data_ptr = ERROR_BASE;
    desc.page = 1;
    submit(desc, e);
    e.status_mask = '0;
    e.allow(ST_HOST_ERROR);
    wait_done(e);
    desc = make_desc(OPC_READ, ch, 3, 0, 630, 0, 9);
    desc.data_ptr = ERROR_BASE + 64'h8000;
    submit(desc, e);
    e.status_mask = '0;
    e.allow(ST_HOST_ERROR);
    e.resolve_at_completion = 1'b0;
    wait_done(e);
    desc.data_ptr = 0;
    submit(desc, e);
    wait_done(e);
  endtask

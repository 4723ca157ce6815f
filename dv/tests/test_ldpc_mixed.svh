  localparam int unsigned MX_CH = 2;
  localparam int unsigned MX_PAGES = 12;

  // page i: an LDPC page and a BCH page (levels 1, 5 and 9 in turn) in one block of each of six luns
  static function pnf_desc_t mixed_desc(int unsigned i);
    int unsigned level = (i % 2 == 0) ? ECC_LDPC : (i % 6 == 1) ? 1 : (i % 6 == 3) ? 5 : 9;
    return make_desc(OPC_PROGRAM, MX_CH, (i / 2) % 4, i / 8, 60, i % 2, level, (i / 2) % 2);
  endfunction

  static function void mixed_counts(pnf_desc_t desc, output int unsigned counts[SLOTS_PER_PAGE]);
    int unsigned most = is_ldpc(desc.t_level) ? LDPC_SURE_ERRORS : T_STEP * desc.t_level;
    foreach (counts[k]) counts[k] = $urandom_range(most);
  endfunction

  static task test_ldpc_mixed();
    pnf_desc_t descs[MX_PAGES];
    pnf_ref_page pages[MX_PAGES];
    pnf_expect waiting[$];
    pnf_expect e;
    hold_reset();
    set_nand_times(1500, 2500, 4000);
    bring_up();
    ldpc_require();

    // programs of both codes in flight together
    foreach (descs[i]) begin
      pages[i] = new();
      pages[i].randomize_contents();
      descs[i] = mixed_desc(i);
      submit(descs[i], e, pages[i], (i % 3 == 0) ? 1 + $urandom_range(31) : 0);
      waiting.push_back(e);
    end
    foreach (waiting[i]) wait_done(waiting[i], 400_000);
    foreach (waiting[i]) begin
      check(waiting[i].got_status == ST_SUCCESS, $sformatf("program %0d (t_level %0d) gave %s", i,
                                                           descs[i].t_level, status_name(waiting[i].got_status)));
      if (waiting[i].got_status != ST_SUCCESS) continue;
      check_raw_page(descs[i], pages[i]);
      if (is_ldpc(descs[i].t_level)) ldpc_record_program(descs[i]);
    end
    waiting.delete();

    // reads of both codes in flight together, clean, then with errors each code corrects
    for (int pass = 0; pass < 2; pass++) begin
      foreach (descs[i]) begin
        pnf_desc_t read = descs[i];
        read.opcode = OPC_READ;
        if (pass == 1) begin
          int unsigned counts[SLOTS_PER_PAGE];
          mixed_counts(read, counts);
          inject_errors(read, counts);
        end
        submit(read, e, null, (i % 4 == 1) ? 1 + $urandom_range(31) : 0);
        waiting.push_back(e);
      end
      foreach (waiting[i]) wait_done(waiting[i], 400_000);
      foreach (waiting[i]) begin
        check(waiting[i].got_status == ST_SUCCESS, $sformatf("pass %0d read %0d (t_level %0d) gave %s", pass, i,
                                                             descs[i].t_level, status_name(waiting[i].got_status)));
        hit(is_ldpc(descs[i].t_level) ? "mixed_ldpc_read" : "mixed_bch_read");
      end
      waiting.delete();
    end

    // the first lun's block erased and its two pages programmed with the other code
    foreach (descs[i]) inject_errors(descs[i], '{default: 0});
    submit(make_desc(OPC_ERASE, MX_CH, 0, 0, 60), e);
    wait_done(e);
    for (int i = 0; i < 2; i++) begin
      pnf_desc_t desc = descs[i];
      desc.t_level = is_ldpc(desc.t_level) ? 7 : ECC_LDPC;
      ldpc_program(desc, e);
      desc.opcode = OPC_READ;
      submit(desc, e);
      wait_done(e);
      check(e.got_status == ST_SUCCESS, $sformatf("page %0d programmed again with t_level %0d, read gave %s", i,
                                                  desc.t_level, status_name(e.got_status)));
    end
    wait_quiet(100_000);
    check_error_counts();
    check_ring_idle();
  endtask

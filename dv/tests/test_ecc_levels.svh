  // every t on one channel, one lun per level, all levels in flight together
  static task ecc_channel(int unsigned ch, int unsigned rotation);
    pnf_desc_t descs[$];
    pnf_expect waiting[$];
    pnf_ref_page pages[$];
    pnf_expect e;

    for (int i = 0; i < T_LEVEL_MAX; i++) begin
      int unsigned level = (i + rotation) % T_LEVEL_MAX + 1;
      pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, i % NUM_CE, i / NUM_CE, 50 + level, ch, level, (i + ch) % 2);
      pnf_ref_page page = new();
      page.randomize_contents();
      submit(desc, e, page);
      descs.push_back(desc);
      pages.push_back(page);
      waiting.push_back(e);
    end
    foreach (waiting[i]) wait_done(waiting[i], 300_000);
    waiting.delete();
    foreach (descs[i]) check_raw_page(descs[i], pages[i]);

    // up to t errors in every slot, exactly t in one
    foreach (descs[i]) begin
      int unsigned t = T_STEP * descs[i].t_level;
      int unsigned counts[SLOTS_PER_PAGE];
      foreach (counts[k]) counts[k] = $urandom_range(t);
      counts[(i + 5) % SLOTS_PER_PAGE] = t;
      inject_errors(descs[i], counts);
      descs[i].opcode = OPC_READ;
      submit(descs[i], e);
      waiting.push_back(e);
    end
    foreach (waiting[i]) wait_done(waiting[i], 300_000);
    foreach (waiting[i]) begin
      check(waiting[i].got_status == ST_SUCCESS && waiting[i].max_corrected == T_STEP * descs[i].t_level,
            $sformatf("ch %0d t %0d: status %s with %0d corrected, expected SUCCESS with %0d", ch,
                      T_STEP * descs[i].t_level, status_name(waiting[i].got_status), waiting[i].max_corrected,
                      T_STEP * descs[i].t_level));
      hit($sformatf("corrected_t%0d", T_STEP * descs[i].t_level));
    end
    waiting.delete();

    // t+1 to t+8 errors in three slots, decided by the decoder
    foreach (descs[i]) begin
      int unsigned t = T_STEP * descs[i].t_level;
      int unsigned counts[SLOTS_PER_PAGE];
      bit [15:0] beyond = '0;
      pnf_fault fault;
      foreach (counts[k]) counts[k] = $urandom_range(t);
      for (int n = 0; n < 3; n++) begin
        int unsigned slot = (i + 4 * n + 1) % SLOTS_PER_PAGE;
        counts[slot] = t + 1 + ((n == 0) ? 0 : (n == 1) ? 7 : $urandom_range(7));
        beyond[slot] = 1'b1;
      end
      inject_errors(descs[i], counts);
      fault = ref_model.fault_at(pnf_ref_model::page_key(descs[i]));
      fault.uncertain = beyond;
      submit(descs[i], e);
      waiting.push_back(e);
    end
    foreach (waiting[i]) wait_done(waiting[i], 300_000);
    foreach (waiting[i]) begin
      note($sformatf("ch %0d t %0d: slots beyond t gave %s", ch, T_STEP * descs[i].t_level,
                     status_name(waiting[i].got_status)));
      hit($sformatf("beyond_t%0d_%s", T_STEP * descs[i].t_level, status_name(waiting[i].got_status)));
    end
    foreach (descs[i]) begin
      pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(descs[i]));
      fault.uncertain = '0;
    end
  endtask

  static task test_ecc_levels();
    hold_reset();
    set_nand_times(1000, 1500, 3000);
    bring_up();
    fork
      ecc_channel(0, 0);
      ecc_channel(3, 4);
      ecc_channel(5, 7);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

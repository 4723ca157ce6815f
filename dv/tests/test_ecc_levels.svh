  // errors past t per page (key 16 * ch + i), decided by galois while the first reads run
  static int unsigned ecc_beyond_counts [int unsigned][SLOTS_PER_PAGE];
  static bit [15:0] ecc_beyond_slots [int unsigned];
  static pnf_desc_t ecc_pages [int unsigned];
  static pnf_fault ecc_decisions [int unsigned];
  static int unsigned ecc_galois_state;
  static string ecc_galois_file;

  // page i of a channel: one lun per level, the level rotated per channel
  static function pnf_desc_t ecc_desc(int unsigned ch, int unsigned rotation, int unsigned i);
    int unsigned level = (i + rotation) % T_LEVEL_MAX + 1;
    return make_desc(OPC_PROGRAM, ch, i % NUM_CE, i / NUM_CE, 50 + level, ch, level, (i + ch) % 2);
  endfunction

  // codeword stream bit of a nand model bit (slot byte * 8 + bit, bit 0 the least significant)
  static function int unsigned ecc_stream_bit(int unsigned model_bit);
    return 8 * (model_bit / 8) + 7 - model_bit % 8;
  endfunction

  static function void ecc_pattern(pnf_desc_t desc, int unsigned slot, int unsigned count, ref int unsigned bits[$]);
    pnf_nand_error_spec spec = new(0);
    tb_top.targets[desc.ch][desc.ce].error_bits(row_of(desc.lun, desc.block, desc.page), slot, count,
                                                spec.span_bytes, bits);
  endfunction

  // three slots past t on every page, written out and handed to galois in the background
  static task ecc_plan(int unsigned channels[$], int unsigned rotations[$]);
    string folder;
    int fd;
    if (!$value$plusargs("OUTDIR=%s", folder)) folder = "build";
    ecc_galois_file = $sformatf("%s/%s_galois", folder, test_name);
    void'($system($sformatf("rm -f %s.in %s.out %s.status", ecc_galois_file, ecc_galois_file, ecc_galois_file)));
    fd = $fopen({ecc_galois_file, ".in"}, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s.in", ecc_galois_file));
      give_up();
    end
    foreach (channels[c]) begin
      for (int i = 0; i < T_LEVEL_MAX; i++) begin
        pnf_desc_t desc = ecc_desc(channels[c], rotations[c], i);
        int unsigned t = T_STEP * desc.t_level;
        int unsigned key = 16 * channels[c] + i;
        bit [15:0] beyond = '0;
        foreach (ecc_beyond_counts[key][k]) ecc_beyond_counts[key][k] = $urandom_range(t);
        for (int n = 0; n < 3; n++) begin
          int unsigned slot = (i + 4 * n + 1) % SLOTS_PER_PAGE;
          ecc_beyond_counts[key][slot] = t + 1 + ((n == 0) ? 0 : (n == 1) ? 7 : $urandom_range(7));
          beyond[slot] = 1'b1;
        end
        ecc_beyond_slots[key] = beyond;
        ecc_pages[key] = desc;
        for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
          int unsigned bits[$];
          string line;
          if (!beyond[k]) continue;
          ecc_pattern(desc, k, ecc_beyond_counts[key][k], bits);
          line = $sformatf("%0d %0d", 16 * key + k, desc.t_level);
          foreach (bits[b]) line = {line, $sformatf(" %0d", ecc_stream_bit(bits[b]))};
          $fdisplay(fd, "%s", line);
        end
      end
    end
    $fclose(fd);
    void'($system($sformatf("(python3 dv/tests/bch_decide.py %s.in %s.out > %s.log 2>&1; echo $? > %s.status) &",
                            ecc_galois_file, ecc_galois_file, ecc_galois_file, ecc_galois_file)));
    ecc_galois_state = 1;
  endtask

  // the first channel to need the decisions waits for galois, so the clock stops meanwhile
  static task ecc_wait_galois();
    int fd;
    int code;
    int unsigned loaded = 0;
    if (ecc_galois_state == 2) return;
    if (ecc_galois_state == 3) begin
      while (ecc_galois_state == 3) clocks(16);
      return;
    end
    ecc_galois_state = 3;
    void'($system($sformatf("i=0; while [ ! -s %s.status ] && [ $i -lt 600 ]; do sleep 1; i=$((i+1)); done",
                            ecc_galois_file)));
    fd = $fopen({ecc_galois_file, ".status"}, "r");
    code = -1;
    if (fd != 0) begin
      void'($fscanf(fd, "%d", code));
      $fclose(fd);
    end
    fd = (code == 0) ? $fopen({ecc_galois_file, ".out"}, "r") : 0;
    if (fd == 0) begin
      fail($sformatf("galois gave no decisions for the slots past t (exit %0d, see %s.log)", code, ecc_galois_file));
      give_up();
    end
    while (!$feof(fd)) begin
      int name;
      int failed;
      int corrected;
      int count;
      int unsigned key;
      int unsigned slot;
      pnf_desc_t desc;
      pnf_fault fault;
      int unsigned bits[$];
      bit difference [int unsigned];
      if ($fscanf(fd, "%d %d %d %d", name, failed, corrected, count) != 4) break;
      key = name / 16;
      slot = name % 16;
      if (!ecc_pages.exists(key) || !ecc_beyond_slots[key][slot]) begin
        fail($sformatf("galois decided slot %0d, which the test did not send", name));
        continue;
      end
      desc = ecc_pages[key];
      if (!ecc_decisions.exists(key)) ecc_decisions[key] = new();
      fault = ecc_decisions[key];
      fault.decided[slot] = 1'b1;
      fault.decided_fail[slot] = failed != 0;
      fault.decided_corrected[slot] = corrected;
      // a miscorrection leaves the injected bits and the decoder's flips in the slot
      ecc_pattern(desc, slot, ecc_beyond_counts[key][slot], bits);
      foreach (bits[b]) difference[ecc_stream_bit(bits[b])] = 1'b1;
      for (int n = 0; n < count; n++) begin
        int bit_number;
        void'($fscanf(fd, "%d", bit_number));
        if (difference.exists(bit_number)) difference.delete(bit_number);
        else difference[bit_number] = 1'b1;
      end
      if (!failed) begin
        foreach (difference[j]) begin
          int unsigned offset;
          if (j >= 8 * (SLOT_DATA_BYTES + SLOT_META_BYTES)) continue;
          offset = (j < 8 * SLOT_DATA_BYTES) ? SLOT_DATA_BYTES * slot + j / 8 :
                   PAGE_DATA_BYTES + 2 * slot + (j / 8 - SLOT_DATA_BYTES);
          if (!fault.decided_xor.exists(offset)) fault.decided_xor[offset] = 8'h00;
          fault.decided_xor[offset] ^= 8'(8'h80 >> (j % 8));
        end
        hit("beyond_t_miscorrected");
      end
      loaded++;
    end
    $fclose(fd);
    check(loaded == 3 * ecc_beyond_slots.num(), $sformatf("galois decided %0d slots past t, expected %0d", loaded,
                                                        3 * ecc_beyond_slots.num()));
    ecc_galois_state = 2;
  endtask

  // every t on one channel, one lun per level, all levels in flight together
  static task ecc_channel(int unsigned ch, int unsigned rotation);
    pnf_desc_t descs[$];
    pnf_expect waiting[$];
    pnf_ref_page pages[$];
    pnf_expect e;

    for (int i = 0; i < T_LEVEL_MAX; i++) begin
      pnf_desc_t desc = ecc_desc(ch, rotation, i);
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

    // t+1 to t+8 errors in three slots, each slot's outcome from galois
    ecc_wait_galois();
    foreach (descs[i]) begin
      int unsigned key = 16 * ch + i;
      int unsigned counts[SLOTS_PER_PAGE] = ecc_beyond_counts[key];
      pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(descs[i]));
      inject_errors(descs[i], counts);
      if (ecc_decisions.exists(key)) begin
        fault.decided = ecc_decisions[key].decided;
        fault.decided_fail = ecc_decisions[key].decided_fail;
        fault.decided_corrected = ecc_decisions[key].decided_corrected;
        fault.decided_xor = ecc_decisions[key].decided_xor;
      end
      check(fault.decided == ecc_beyond_slots[key], $sformatf("ch %0d t %0d: galois decided slots %04h of %04h", ch,
                                                              T_STEP * descs[i].t_level, fault.decided,
                                                              ecc_beyond_slots[key]));
      submit(descs[i], e);
      waiting.push_back(e);
    end
    foreach (waiting[i]) wait_done(waiting[i], 300_000);
    foreach (waiting[i]) begin
      check(waiting[i].fail_map[15:0] == (ecc_beyond_slots[16 * ch + i] & waiting[i].fail_map[15:0]),
            $sformatf("ch %0d t %0d: expected fail_map %04h names a slot that is not past t", ch,
                      T_STEP * descs[i].t_level, waiting[i].fail_map[15:0]));
      note($sformatf("ch %0d t %0d: slots past t gave %s, fail_map %04h", ch, T_STEP * descs[i].t_level,
                     status_name(waiting[i].got_status), waiting[i].fail_map[15:0]));
      hit($sformatf("beyond_t%0d_%s", T_STEP * descs[i].t_level, status_name(waiting[i].got_status)));
    end
    foreach (descs[i]) begin
      pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(descs[i]));
      fault.decided = '0;
      fault.decided_xor.delete();
    end
  endtask

  static task test_ecc_levels();
    int unsigned channels[$] = '{0, 3, 5};
    int unsigned rotations[$] = '{0, 4, 7};
    hold_reset();
    set_nand_times(1000, 1500, 3000);
    bring_up();
    ecc_plan(channels, rotations);
    fork
      ecc_channel(0, 0);
      ecc_channel(3, 4);
      ecc_channel(5, 7);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

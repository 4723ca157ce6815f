  localparam int unsigned MISCORRECT_LEVELS [3] = '{1, 5, 9};

  // flipped bits of each miscorrected slot (name 16 * key + slot) and galois's decisions per page
  static int unsigned miscorrect_bits [int unsigned][$];
  static int unsigned miscorrect_flips [int unsigned];
  static bit [15:0] miscorrect_slots [int unsigned];
  static pnf_fault miscorrect_decisions [int unsigned];
  static string miscorrect_file;

  // page i of a channel: one ce per level, the level rotated per channel
  static function pnf_desc_t miscorrect_desc(int unsigned ch, int unsigned i);
    int unsigned level = MISCORRECT_LEVELS[(i + ch) % $size(MISCORRECT_LEVELS)];
    return make_desc(OPC_PROGRAM, ch, i, ch % 2, 60 + i, ch, level, (i + ch) % 2);
  endfunction

  static function void decimal_fields(string line, ref int unsigned values[$]);
    int unsigned value = 0;
    bit digits = 1'b0;
    values.delete();
    for (int c = 0; c < line.len(); c++) begin
      byte character = line[c];
      if (character >= "0" && character <= "9") begin
        value = 10 * value + (character - "0");
        digits = 1'b1;
      end else if (digits) begin
        values.push_back(value);
        value = 0;
        digits = 1'b0;
      end
    end
    if (digits) values.push_back(value);
  endfunction

  // two slots of every page get another codeword plus f <= t flips, one of them exactly t
  static task miscorrect_plan(int unsigned channels[$]);
    string folder;
    int fd;
    if (!$value$plusargs("OUTDIR=%s", folder)) folder = "build";
    miscorrect_file = $sformatf("%s/%s_galois", folder, test_name);
    void'($system($sformatf("rm -f %s.req %s.in %s.out %s.status", miscorrect_file, miscorrect_file, miscorrect_file,
                            miscorrect_file)));
    fd = $fopen({miscorrect_file, ".req"}, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s.req", miscorrect_file));
      give_up();
    end
    foreach (channels[c]) begin
      for (int i = 0; i < $size(MISCORRECT_LEVELS); i++) begin
        pnf_desc_t desc = miscorrect_desc(channels[c], i);
        int unsigned t = T_STEP * desc.t_level;
        int unsigned key = 16 * channels[c] + i;
        int unsigned first = (i + 3 * channels[c]) % SLOTS_PER_PAGE;
        int unsigned second = (first + 7) % SLOTS_PER_PAGE;
        miscorrect_slots[key] = (16'h1 << first) | (16'h1 << second);
        miscorrect_flips[16 * key + first] = t;
        miscorrect_flips[16 * key + second] = $urandom_range(t - 1, 1);
        $fdisplay(fd, "%0d %0d %0d %0d 1", 16 * key + first, desc.t_level, $urandom, t);
        $fdisplay(fd, "%0d %0d %0d %0d 0", 16 * key + second, desc.t_level, $urandom,
                  miscorrect_flips[16 * key + second]);
      end
    end
    $fclose(fd);
    void'($system($sformatf({"( (python3 dv/tests/bch_miscorrect.py %s.req %s.in && python3 dv/tests/bch_decide.py %s.in %s.out)",
                             " > %s.log 2>&1; echo $? > %s.status) &"}, miscorrect_file, miscorrect_file, miscorrect_file,
                            miscorrect_file, miscorrect_file, miscorrect_file)));
  endtask

  // the clock stops while galois builds the patterns and decides them
  static task miscorrect_wait_galois();
    int fd;
    int code = -1;
    int unsigned loaded = 0;
    void'($system($sformatf("i=0; while [ ! -s %s.status ] && [ $i -lt 1500 ]; do sleep 1; i=$((i+1)); done",
                            miscorrect_file)));
    fd = $fopen({miscorrect_file, ".status"}, "r");
    if (fd != 0) begin
      void'($fscanf(fd, "%d", code));
      $fclose(fd);
    end
    fd = (code == 0) ? $fopen({miscorrect_file, ".in"}, "r") : 0;
    if (fd == 0) begin
      fail($sformatf("galois gave no miscorrection patterns (exit %0d, see %s.log)", code, miscorrect_file));
      give_up();
    end

    // patterns as stream bits
    while (!$feof(fd)) begin
      string line;
      int unsigned fields[$];
      void'($fgets(line, fd));
      decimal_fields(line, fields);
      if (fields.size() < 2) continue;
      miscorrect_bits[fields[0]] = fields[2:$];
    end
    $fclose(fd);

    // decisions, and the page bytes that the decoder's codeword changes
    fd = $fopen({miscorrect_file, ".out"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s.out", miscorrect_file));
      give_up();
    end
    while (!$feof(fd)) begin
      int name;
      int failed;
      int corrected;
      int count;
      int unsigned key;
      int unsigned slot;
      pnf_fault fault;
      bit difference [int unsigned];
      if ($fscanf(fd, "%d %d %d %d", name, failed, corrected, count) != 4) break;
      key = name / 16;
      slot = name % 16;
      if (!miscorrect_slots.exists(key) || !miscorrect_slots[key][slot] || !miscorrect_bits.exists(name)) begin
        fail($sformatf("galois decided slot %0d, which the test did not send", name));
        continue;
      end
      if (!miscorrect_decisions.exists(key)) miscorrect_decisions[key] = new();
      fault = miscorrect_decisions[key];
      fault.decided[slot] = 1'b1;
      fault.decided_fail[slot] = failed != 0;
      fault.decided_corrected[slot] = corrected;
      foreach (miscorrect_bits[name][b]) difference[miscorrect_bits[name][b]] = 1'b1;
      for (int n = 0; n < count; n++) begin
        int bit_number;
        void'($fscanf(fd, "%d", bit_number));
        if (difference.exists(bit_number)) difference.delete(bit_number);
        else difference[bit_number] = 1'b1;
      end
      foreach (difference[j]) begin
        int unsigned offset;
        if (failed || j >= 8 * (SLOT_DATA_BYTES + SLOT_META_BYTES)) continue;
        offset = (j < 8 * SLOT_DATA_BYTES) ? SLOT_DATA_BYTES * slot + j / 8 :
                 PAGE_DATA_BYTES + 2 * slot + (j / 8 - SLOT_DATA_BYTES);
        if (!fault.decided_xor.exists(offset)) fault.decided_xor[offset] = 8'h00;
        fault.decided_xor[offset] ^= 8'(8'h80 >> (j % 8));
      end

      // the pattern lies within its flip count of another codeword, so galois must take it there
      check(!failed && corrected == int'(miscorrect_flips[name]),
            $sformatf("slot %0d: galois gave failure %0d with %0d corrected for a pattern %0d flips from a codeword",
                      name, failed, corrected, miscorrect_flips[name]));
      loaded++;
    end
    $fclose(fd);
    check(loaded == 2 * miscorrect_slots.num(), $sformatf("galois decided %0d miscorrected slots, expected %0d", loaded,
                                                          2 * miscorrect_slots.num()));
    foreach (miscorrect_decisions[key]) begin
      check(miscorrect_decisions[key].decided_xor.num() != 0,
            $sformatf("page %0d: the decoded codewords change no data or metadata byte", key));
    end
  endtask

  static task miscorrect_channel(int unsigned ch);
    pnf_desc_t descs[$];
    pnf_expect waiting[$];
    pnf_ref_page pages[$];
    pnf_expect e;

    for (int i = 0; i < $size(MISCORRECT_LEVELS); i++) begin
      pnf_desc_t desc = miscorrect_desc(ch, i);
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

    // the miscorrected slots beside up to t errors in every other slot
    miscorrect_wait_galois_once();
    foreach (descs[i]) begin
      int unsigned key = 16 * ch + i;
      int unsigned t = T_STEP * descs[i].t_level;
      pnf_nand_error_spec spec = new(0);
      pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(descs[i]));
      for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
        int unsigned name = 16 * key + k;
        if (miscorrect_slots[key][k]) begin
          spec.exact[k] = 1'b1;
          spec.exact_bits[k].delete();
          foreach (miscorrect_bits[name][b]) spec.exact_bits[k].push_back(ecc_stream_bit(miscorrect_bits[name][b]));
          fault.bit_errors[k] = 0;
        end else begin
          spec.base[k] = $urandom_range(t);
          fault.bit_errors[k] = spec.base[k];
        end
      end
      spec.floor_errors = 4096;
      fault.has_errors = 1'b1;
      if (miscorrect_decisions.exists(key)) begin
        fault.decided = miscorrect_decisions[key].decided;
        fault.decided_fail = miscorrect_decisions[key].decided_fail;
        fault.decided_corrected = miscorrect_decisions[key].decided_corrected;
        fault.decided_xor = miscorrect_decisions[key].decided_xor;
      end
      check(fault.decided == miscorrect_slots[key], $sformatf("ch %0d t %0d: galois decided slots %04h of %04h", ch, t,
                                                              fault.decided, miscorrect_slots[key]));
      tb_top.targets[ch][descs[i].ce].set_errors(descs[i].lun, row_of(descs[i].lun, descs[i].block, descs[i].page),
                                                 spec);
      descs[i].opcode = OPC_READ;
      submit(descs[i], e);
      waiting.push_back(e);
    end
    foreach (waiting[i]) wait_done(waiting[i], 300_000);
    foreach (waiting[i]) begin
      int unsigned t = T_STEP * descs[i].t_level;
      check(waiting[i].got_status == ST_SUCCESS,
            $sformatf("ch %0d t %0d: status %s with fail_map %04h, expected SUCCESS with two slots miscorrected", ch, t,
                      status_name(waiting[i].got_status), waiting[i].fail_map[15:0]));
      note($sformatf("ch %0d t %0d: slots %04h miscorrected, status %s, max_corrected %0d", ch, t,
                     miscorrect_slots[16 * ch + i], status_name(waiting[i].got_status), waiting[i].max_corrected));
      hit($sformatf("miscorrected_t%0d", t));
    end
    foreach (descs[i]) begin
      pnf_fault fault = ref_model.fault_at(pnf_ref_model::page_key(descs[i]));
      fault.decided = '0;
      fault.decided_xor.delete();
    end
  endtask

  static int unsigned miscorrect_galois_state;

  // the first channel to need the patterns waits for galois, the others wait for that channel
  static task miscorrect_wait_galois_once();
    if (miscorrect_galois_state == 2) return;
    if (miscorrect_galois_state == 1) begin
      while (miscorrect_galois_state == 1) clocks(16);
      return;
    end
    miscorrect_galois_state = 1;
    miscorrect_wait_galois();
    miscorrect_galois_state = 2;
  endtask

  static task test_ecc_miscorrect();
    int unsigned channels[$] = '{1, 4, 6};
    hold_reset();
    set_nand_times(1000, 1500, 3000);
    bring_up();
    miscorrect_galois_state = 0;
    miscorrect_plan(channels);
    fork
      miscorrect_channel(1);
      miscorrect_channel(4);
      miscorrect_channel(6);
    join
    wait_quiet(200_000);
    check_error_counts();
    check_ring_idle();
  endtask

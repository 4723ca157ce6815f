  static function int unsigned ring_distance(int unsigned from, int unsigned to);
    return (to + sq_entries - from) % sq_entries;
  endfunction

  static task read_intake(output int unsigned head, output int unsigned tags_free);
    logic [31:0] value;
    reg_read(REG_SQ_HEAD, value);
    head = value[14:0];
    reg_read(REG_GLOBAL_STATUS, value);
    tags_free = value[24:16];
  endtask

  // long erases on 16 luns hold their tags while 300 reads queue behind them
  static task test_tag_exhaust();
    localparam int unsigned READS = 300;
    localparam int unsigned ERASE_CLOCKS = 40_000;
    localparam int unsigned HOLD_CLOCKS = 4_000;
    pnf_expect erases[$];
    pnf_expect by_slot[$];
    pnf_expect e;
    int unsigned slot_of [int unsigned];
    bit tag_held [NUM_TAGS];
    int unsigned base;
    int unsigned head;
    int unsigned tags_free;
    int unsigned done_before;
    int first_resumed = -1;
    longint unsigned start;

    hold_reset();
    set_nand_times(1000, 2000, 3000);
    fresh_state();
    wait_init();
    ring_setup(512, 512);
    start_poller();

    // two pages on both luns of ce 0 of every channel
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lun = 0; lun < 2; lun++) begin
        submit(make_desc(OPC_PROGRAM, ch, 0, lun, 10, 0, 9), e, null, 0, 1'b0);
        submit(make_desc(OPC_PROGRAM, ch, 0, lun, 11, 0, 9, 1'b1), e, null, 0, 1'b0);
      end
    end
    doorbell();
    wait_quiet(400_000, "programs");
    check_ring_idle();
    base = sq_tail;

    // an erase holds every one of those luns
    set_nand_times(1000, 2000, ERASE_CLOCKS);
    cqe_log.delete();
    cqe_record = 1'b1;
    done_before = completed;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lun = 0; lun < 2; lun++) begin
        submit(make_desc(OPC_ERASE, ch, 0, lun, 20), e, null, 0, 1'b0);
        slot_of[e.desc.cid] = by_slot.size();
        by_slot.push_back(e);
        erases.push_back(e);
      end
    end
    doorbell();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lun = 0; lun < 2; lun++) wait_lun_kind(ch, 0, lun, KIND_ERASE, 20_000);
    end
    read_intake(head, tags_free);
    check(ring_distance(base, head) == erases.size(),
          $sformatf("SQ_HEAD is %0d with the erases running, expected %0d", head, (base + erases.size()) % sq_entries));
    check(tags_free == NUM_TAGS - erases.size(),
          $sformatf("GLOBAL_STATUS.TAGS_FREE is %0d with %0d erases running, expected %0d", tags_free, erases.size(),
                    NUM_TAGS - erases.size()));

    // more reads than free tags, under one doorbell
    for (int n = 0; n < READS; n++) begin
      int unsigned index = n % (2 * NUM_CH);
      int unsigned second = (n / (2 * NUM_CH)) % 2;
      submit(make_desc(OPC_READ, index / 2, 0, index % 2, 10 + second, 0, 9, second), e, null, 0, 1'b0);
      slot_of[e.desc.cid] = by_slot.size();
      by_slot.push_back(e);
    end
    doorbell();

    // intake stops once every tag is held
    start = tb_top.cycle;
    do begin
      clocks(64);
      read_intake(head, tags_free);
    end while (ring_distance(base, head) < NUM_TAGS && tb_top.cycle - start < 20_000);
    note($sformatf("intake stopped %0d clocks after the doorbell at SQ_HEAD %0d with TAGS_FREE %0d",
                   tb_top.cycle - start, head, tags_free));
    check(ring_distance(base, head) == NUM_TAGS,
          $sformatf("SQ_HEAD is %0d once intake stopped, expected %0d (%0d descriptors past the erases' first slot)",
                    head, (base + NUM_TAGS) % sq_entries, NUM_TAGS));
    check(tags_free == 0, $sformatf("GLOBAL_STATUS.TAGS_FREE is %0d once intake stopped, expected 0", tags_free));
    for (int round = 0; round < 8; round++) begin
      clocks(HOLD_CLOCKS / 8);
      read_intake(head, tags_free);
      check(ring_distance(base, head) == NUM_TAGS,
            $sformatf("SQ_HEAD moved to %0d while no tag was free, expected it to stay at %0d", head,
                      (base + NUM_TAGS) % sq_entries));
      check(tags_free == 0, $sformatf("GLOBAL_STATUS.TAGS_FREE is %0d while every tag is held, expected 0", tags_free));
    end
    reg_expect(REG_CQ_TAIL, cq_head, 32'h7FFF, "CQ_TAIL while every tag is held");
    check(completed == done_before,
          $sformatf("%0d commands completed while every erase was still running", completed - done_before));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lun = 0; lun < 2; lun++) begin
        check(tb_top.targets[ch][0].lun[lun].kind == KIND_ERASE,
              $sformatf("ch %0d ce 0 lun %0d: the erase ended inside the hold window, so the stop was not held", ch, lun));
      end
    end
    hit("tag_pool_exhausted");

    // intake resumes as the erases return their tags
    wait_quiet(600_000, "commands of the exhausted pool");
    cqe_record = 1'b0;
    check(cqe_log.size() == by_slot.size(),
          $sformatf("%0d completion entries after the programs, expected %0d", cqe_log.size(), by_slot.size()));

    // an entry is taken when at most 256 descriptors are ahead of the tags returned before it
    foreach (cqe_log[i]) begin
      int unsigned taken = ring_distance(base, cqe_log[i].sq_head);
      if (!slot_of.exists(cqe_log[i].cid)) continue;
      check(taken <= NUM_TAGS + i,
            $sformatf("completion %0d (cid %0d) carries sq_head %0d, %0d descriptors taken with only %0d tags returned",
                      i, cqe_log[i].cid, cqe_log[i].sq_head, taken, i));
      check(taken > slot_of[cqe_log[i].cid],
            $sformatf("completion %0d (cid %0d) carries sq_head %0d, before its own descriptor in slot %0d", i,
                      cqe_log[i].cid, cqe_log[i].sq_head, (base + slot_of[cqe_log[i].cid]) % sq_entries));
      if (first_resumed < 0 && taken > NUM_TAGS) first_resumed = i;
    end
    check(first_resumed >= 0, "no completion entry shows intake past the stop");
    note($sformatf("intake passed the stop by completion entry %0d", first_resumed));

    // the commands held at the stop carry every tag once
    for (int i = 0; i < NUM_TAGS; i++) begin
      int unsigned tag = by_slot[i].got_tag;
      check(!tag_held[tag], $sformatf("cid %0d carries tag %0d, which another command held at the stop carries too",
                                      by_slot[i].desc.cid, tag));
      tag_held[tag] = 1'b1;
    end

    check_ring_idle();
  endtask

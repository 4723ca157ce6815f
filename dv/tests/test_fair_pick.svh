  localparam int unsigned FAIR_STREAMS = 8;
  localparam int unsigned FAIR_FIRST_BLOCK = 10;
  localparam int unsigned FAIR_TARGET_BLOCK = 20;
  localparam int unsigned FAIR_TARGET_TAG = NUM_TAGS - 1;

  // Reads to blocks 10 to 17 of one lun, one in flight per block and each replaced as soon as it
  // completes, with one read to block 20 taking tag 255 among them. The tag pool hands out 0 to 255
  // in order after reset, so the read to block 20 is the 256th command, and every stream read after
  // it takes a lower tag.
  static task test_fair_pick();
    localparam int unsigned CH = 0;
    pnf_expect stream [FAIR_STREAMS][$];
    pnf_expect target;
    pnf_expect e;
    lun_watch w;
    bit target_sent = 1'b0;
    longint unsigned target_at = 0;
    int unsigned issued [FAIR_STREAMS];
    int unsigned after_target = 0;
    int unsigned passed = 0;
    int target_read = -1;
    int unsigned seen_tags [int unsigned];
    int unsigned repeated = 0;

    hold_reset();
    set_nand_times(1500, 2500, 5000);
    bring_up();
    for (int s = 0; s < FAIR_STREAMS; s++) program_known(CH, 0, 0, FAIR_FIRST_BLOCK + s, 0);
    program_known(CH, 0, 0, FAIR_TARGET_BLOCK, 0);

    // quick commands on the other channels use up the low tags
    while (submitted < NUM_TAGS - 1 - FAIR_STREAMS) begin
      int unsigned n = submitted;
      submit(make_desc(OPC_READ_ID, 1 + n % (NUM_CH - 1), (n / 7) % NUM_CE, (n / 56) % 2), e, null, 0,
             submitted == NUM_TAGS - 2 - FAIR_STREAMS);
    end
    start_watch(CH, 0, 0, w);

    // the stream runs until the read to block 20 has completed and eight more stream reads have
    // been sent, or until 255 stream reads have been sent after it
    foreach (issued[s]) issued[s] = 0;
    forever begin
      bit all_done;
      bit stop;
      all_done = 1'b1;
      stop = target_sent && (after_target >= NUM_TAGS - 1 || target.completed && after_target >= FAIR_STREAMS);
      for (int s = 0; s < FAIR_STREAMS; s++) begin
        if (stream[s].size() != 0 && !stream[s][$].completed) begin
          all_done = 1'b0;
          continue;
        end
        if (stop) continue;
        if (!target_sent && submitted == NUM_TAGS - 1) begin
          submit(make_desc(OPC_READ, CH, 0, 0, FAIR_TARGET_BLOCK, 0, 9), target);
          target_at = model_now(CH);
          target_sent = 1'b1;
        end
        submit(make_desc(OPC_READ, CH, 0, 0, FAIR_FIRST_BLOCK + s, 0, 9), e);
        stream[s].push_back(e);
        if (target_sent) after_target++;
        all_done = 1'b0;
      end
      if (stop && all_done) break;
      clocks(32);
    end
    wait_quiet(400_000);
    w.stop = 1'b1;

    // each 00h of a stream block belongs to the read of that block in flight at the time
    foreach (w.reads[i]) begin
      int unsigned block = (w.reads[i].row >> 8) & 12'hFFF;
      if (block == FAIR_TARGET_BLOCK) begin
        if (target_read < 0) target_read = i;
        continue;
      end
      if (block < FAIR_FIRST_BLOCK || block >= FAIR_FIRST_BLOCK + FAIR_STREAMS) begin
        fail($sformatf("fair pick: a read of row %06h reached the lun", w.reads[i].row));
        continue;
      end
      if (issued[block - FAIR_FIRST_BLOCK] >= stream[block - FAIR_FIRST_BLOCK].size()) begin
        fail($sformatf("fair pick: more reads of block %0d reached the lun than were sent", block));
        continue;
      end
      e = stream[block - FAIR_FIRST_BLOCK][issued[block - FAIR_FIRST_BLOCK]++];
      if (target_read < 0 && w.reads[i].at > target_at) begin
        passed++;
        if (seen_tags.exists(e.got_tag)) repeated++;
        else seen_tags[e.got_tag] = 1;
      end
    end

    check(target.got_tag == FAIR_TARGET_TAG,
          $sformatf("fair pick: the read to block %0d took tag %0d, expected %0d", FAIR_TARGET_BLOCK, target.got_tag,
                    FAIR_TARGET_TAG));
    check(target_read >= 0, "fair pick: the read with tag 255 never reached the lun");
    check(repeated == 0 && passed < NUM_TAGS,
          $sformatf("fair pick: %0d stream reads passed the read with tag 255, %0d of them with a tag that had passed it before",
                    passed, repeated));
    foreach (stream[s]) begin
      check(issued[s] == stream[s].size(),
            $sformatf("fair pick: %0d of %0d reads of block %0d reached the lun", issued[s], stream[s].size(),
                      FAIR_FIRST_BLOCK + s));
    end
    note($sformatf("fair pick: %0d stream reads sent after the read with tag 255, %0d reached the lun before it",
                   after_target, passed));
    if (passed != 0) hit("fair_pick_passed_over");
    check_ring_idle();
  endtask

  // Reads queued under one doorbell while LUN 0 of CE 2 erases (or programs). Reads to the same
  // block form a chain, so each one after the first becomes eligible only when the read before it
  // is final, which may come after the resume has been decided.
  static task suspend_chain_case(int unsigned ch, bit on_program, int unsigned limit, int unsigned per_suspend,
                                    int unsigned blocks[$], int unsigned pages[$]);
    int unsigned ce = 2;
    pnf_expect op_entry;
    pnf_expect reads[$];
    pnf_expect e;
    lun_watch w;
    int unsigned in_suspension [int unsigned];
    int unsigned order [$];
    int unsigned previous;
    int unsigned late = 0;
    string placement = "";
    string kind = "erase";
    string what;

    if (on_program) kind = "program";
    what = $sformatf("ch %0d %s chain, limit %0d, %0d per suspension", ch, kind, limit, per_suspend);

    set_lun_limits(ch, ce, 0, limit, per_suspend);
    foreach (blocks[i]) begin
      bit seen = 1'b0;
      for (int j = 0; j < i; j++) if (blocks[j] == blocks[i] && pages[j] == pages[i]) seen = 1'b1;
      if (!seen) program_known(ch, ce, 0, blocks[i], pages[i]);
    end
    tb_top.phy_times[ch].t_bers = 60_000;
    tb_top.phy_times[ch].t_prog = 60_000;
    start_watch(ch, ce, 0, w);

    if (on_program) submit(make_desc(OPC_PROGRAM, ch, ce, 0, 40, 0, 9), op_entry);
    else submit(make_desc(OPC_ERASE, ch, ce, 0, 40), op_entry);
    wait_kind(ch, ce, 0, on_program ? KIND_PROGRAM : KIND_ERASE);
    clocks(1500);
    foreach (blocks[i]) begin
      submit(make_desc(OPC_READ, ch, ce, 0, blocks[i], pages[i], 9), e, null, 0, i == blocks.size() - 1);
      reads.push_back(e);
    end
    foreach (reads[i]) wait_done(reads[i], 600_000);
    wait_done(op_entry, 600_000);
    w.stop = 1'b1;

    check(w.reads.size() == blocks.size(),
          $sformatf("%s: %0d reads reached the lun, expected %0d", what, w.reads.size(), blocks.size()));
    check(w.op_ends.size() == 1, $sformatf("%s: the operation ended %0d times, expected once", what, w.op_ends.size()));
    check(w.suspensions <= limit, $sformatf("%s: %0d suspensions, above the limit", what, w.suspensions));
    check_resumes(w, w.suspensions, what);

    // reads of one block reach the lun in arrival order
    foreach (w.reads[n]) begin
      int index = -1;
      foreach (blocks[i]) begin
        bit taken = 1'b0;
        foreach (order[k]) if (order[k] == i) taken = 1'b1;
        if (!taken && index < 0 && w.reads[n].row == row_of(0, blocks[i], pages[i])) index = i;
      end
      if (index < 0) begin
        fail($sformatf("%s: read %0d of row %06h matches no queued read", what, n, w.reads[n].row));
        continue;
      end
      foreach (order[k]) begin
        check(!(blocks[order[k]] == blocks[index] && order[k] > index),
              $sformatf("%s: read %0d (block %0d page %0d) reached the lun after read %0d of the same block", what,
                        index, blocks[index], pages[index], order[k]));
      end
      order.push_back(index);
      placement = {placement, $sformatf(" %0d", w.reads[n].suspension)};
    end

    // Suspensions are used in turn, none takes more than its share, and a read waits for the end
    // of the operation only once every suspension allowed has been used.
    previous = 1;
    foreach (w.reads[n]) begin
      int unsigned s = w.reads[n].suspension;
      if (s == 0) begin
        late++;
        check(w.op_ends.size() != 0 && w.reads[n].at > w.op_ends[0],
              $sformatf("%s: read %0d ran outside a suspension before the operation ended", what, n));
        continue;
      end
      if (!in_suspension.exists(s)) in_suspension[s] = 0;
      in_suspension[s]++;
      check(late == 0, $sformatf("%s: read %0d ran in suspension %0d after a read that waited for the end", what, n, s));
      check(n == 0 ? s == 1 : (s == previous || s == previous + 1),
            $sformatf("%s: read %0d ran in suspension %0d after suspension %0d", what, n, s, previous));
      check(w.op_ends.size() != 0 && w.reads[n].at < w.op_ends[0],
            $sformatf("%s: read %0d in suspension %0d issued 00h after the operation ended", what, n, s));
      previous = s;
    end
    foreach (in_suspension[s]) begin
      check(in_suspension[s] <= per_suspend,
            $sformatf("%s: %0d reads in suspension %0d, above %0d", what, in_suspension[s], s, per_suspend));
    end
    if (late != 0) begin
      check(w.suspensions == limit,
            $sformatf("%s: %0d reads waited for the end of the operation after only %0d of %0d suspensions", what, late,
                      w.suspensions, limit));
    end
    note($sformatf("%s: suspensions of the reads in lun order:%s", what, placement));
    tb_top.phy_times[ch].t_bers = 5000;
    tb_top.phy_times[ch].t_prog = 2500;
    hit({"suspend_chain_", kind});
  endtask

  static task test_suspend_chain();
    suspend_setup();
    fork
      suspend_chain_case(0, 1'b0, 3, 2, '{10, 10, 10, 10}, '{0, 1, 2, 3});
      suspend_chain_case(1, 1'b0, 2, 3, '{10, 10, 11, 10}, '{0, 1, 0, 2});
      suspend_chain_case(2, 1'b0, 3, 1, '{10, 10, 10, 10}, '{0, 1, 2, 3});
      suspend_chain_case(3, 1'b1, 2, 2, '{10, 10, 10}, '{0, 1, 2});
      suspend_chain_case(4, 1'b0, 4, 4, '{10, 10, 10, 10}, '{0, 0, 0, 0});
      suspend_chain_case(5, 1'b0, 3, 2, '{10, 11, 10, 11, 10}, '{0, 0, 1, 1, 2});
    join
    wait_quiet(400_000);
    check_ring_idle();
  endtask

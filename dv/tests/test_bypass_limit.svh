  localparam int unsigned BYPASS_CE = 1;
  localparam int unsigned BYPASS_RESET_LIMIT = 4;
  localparam int unsigned BYPASS_HELD_BLOCK = 30;
  localparam int unsigned BYPASS_QUEUED_BLOCK = 20;
  localparam longint unsigned BYPASS_ERASE_BUSY = 12_000;

  // An erase of lun 0 holds the lun while a program or erase of another block and limit + 1 reads
  // queue behind it, the reads alternating between two blocks so that one of them is always a
  // head that may go. Once the erase ends, reads pass the non-read up to the bypass limit.
  static task bypass_limit_case(int unsigned ch, int unsigned limit, bit queued_program);
    int unsigned ce = BYPASS_CE;
    int unsigned reads_total = limit + 1;
    string kind = "erase";
    string what;
    bit [7:0] confirm = queued_program ? 8'h10 : 8'hD0;
    pnf_expect held;
    pnf_expect queued;
    pnf_expect reads[$];
    pnf_expect e;
    int held_end = -1;
    int queued_at = -1;
    int unsigned passed = 0;
    int unsigned array_reads = 0;

    if (queued_program) kind = "program";
    what = $sformatf("ch %0d, %s behind reads, BYPASS_LIMIT %0d", ch, kind, limit);
    program_page(ch, ce, 0, 10, 0, 9);
    program_page(ch, ce, 0, 11, 0, 9);
    if (limit == BYPASS_RESET_LIMIT) begin
      reg_expect(lun_reg(ch, ce, 0, LUN_LIMITS), 32'h0000_0423, '1, $sformatf("LUN_LIMITS of ch %0d ce %0d lun 0", ch, ce));
    end else begin
      reg_write(lun_reg(ch, ce, 0, LUN_LIMITS), (limit << 8) | 32'h23);
    end
    tb_top.phy_times[ch].t_bers = BYPASS_ERASE_BUSY;
    start_log(ch, ce);

    submit(make_desc(OPC_ERASE, ch, ce, 0, BYPASS_HELD_BLOCK), held);
    wait_lun_kind(ch, ce, 0, KIND_ERASE);
    tb_top.phy_times[ch].t_bers = 3000;
    submit(make_desc(queued_program ? OPC_PROGRAM : OPC_ERASE, ch, ce, 0, BYPASS_QUEUED_BLOCK), queued);
    for (int n = 0; n < reads_total; n++) begin
      submit(make_desc(OPC_READ, ch, ce, 0, 10 + n % 2, 0, 9), e);
      reads.push_back(e);
    end
    clocks(1000);
    check(tb_top.targets[ch][ce].lun[0].kind == KIND_ERASE,
          $sformatf("%s: the first erase ended before every command was queued behind it", what));

    wait_done(held, 100_000);
    wait_done(queued, 200_000);
    foreach (reads[i]) wait_done(reads[i], 200_000);

    // count the array reads of the lun between the first erase and the queued command
    foreach (tb_top.targets[ch][ce].events[i]) begin
      pnf_nand_event_t event_record = tb_top.targets[ch][ce].events[i];
      int unsigned block = (event_record.value >> 8) & 12'hFFF;
      if (event_record.lun != 0) continue;
      if (held_end < 0) begin
        if (event_record.cmd == 8'hD0 && block == BYPASS_HELD_BLOCK) held_end = i;
        continue;
      end
      if (event_record.cmd == 8'h30) begin
        array_reads++;
        if (queued_at < 0) passed++;
      end
      if (queued_at < 0 && event_record.cmd == confirm && block == BYPASS_QUEUED_BLOCK) queued_at = i;
    end
    note($sformatf("%s: %0d of %0d reads went before the %s", what, passed, reads_total, kind));
    check(held_end >= 0 && queued_at >= 0,
          $sformatf("%s: the event log lacks the first erase (%0d) or the queued command (%0d)", what, held_end, queued_at));
    check(array_reads == reads_total, $sformatf("%s: %0d array reads, expected %0d", what, array_reads, reads_total));
    if (queued_program) begin
      // the program is staged only once its lun runs a read, so at least one read goes first
      check(passed >= 1 && passed <= limit,
            $sformatf("%s: %0d reads went before the program, expected 1 to %0d", what, passed, limit));
    end else begin
      check(passed == limit, $sformatf("%s: %0d reads went before the erase, expected %0d", what, passed, limit));
    end
    hit({"bypass_limit_", kind});
    if (passed == limit) hit("bypass_limit_reached");
  endtask

  static task test_bypass_limit();
    hold_reset();
    set_nand_times(500, 2000, 3000);
    bring_up();
    fork
      bypass_limit_case(0, BYPASS_RESET_LIMIT, 1'b0);
      bypass_limit_case(1, BYPASS_RESET_LIMIT, 1'b1);
      bypass_limit_case(2, 2, 1'b0);
      bypass_limit_case(3, 1, 1'b1);
      bypass_limit_case(4, 0, 1'b0);
    join
    wait_quiet(100_000);
    check_ring_idle();
  endtask

  localparam int unsigned SLD2_OWNER_CH = 0;
  localparam int unsigned SLD2_MATES_CH = 1;
  localparam int unsigned SLD2_PAIR_CH = 2;

  // Two reads on CE mates fail at once with target-scope retry entries while another channel owns
  // the store, and a read pair has both halves going soft. The cycle watchdog catches a hang.
  static task test_soft_ld2();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t owner;
    pnf_desc_t mates[2];
    pnf_desc_t halves[2];
    pnf_expect owner_entry;
    pnf_expect mate_entries[2];
    pnf_expect half_entries[2];
    pnf_expect blocker;
    pnf_expect e;
    soft_start();
    soft_channel(SLD2_OWNER_CH, 1, SOFT_LEN_MAX);
    soft_channel(SLD2_MATES_CH, 1, SOFT_LEN_MAX, SOFT_MAG_RESET, 1'b1);
    soft_channel(SLD2_PAIR_CH, 1, SOFT_LEN_MAX);
    for (int lun = 0; lun < 2; lun++) begin
      mates[lun] = make_desc(OPC_PROGRAM, SLD2_MATES_CH, 0, lun, 61 + lun, 0, ECC_LDPC, lun == 0);
      ldpc_program(mates[lun], e);
      halves[lun] = pairs_desc(OPC_PROGRAM, SLD2_PAIR_CH, 0, 0, 64 + lun, 0, 1'b0, 1'b1);
      halves[lun].t_level = ECC_LDPC;
      ldpc_program(halves[lun], e);
    end

    soft_owner(SLD2_OWNER_CH, 60, owner, owner_entry);
    soft_kinds(kinds, 16'h0003);
    doorbell_holds++;
    for (int lun = 0; lun < 2; lun++) soft_submit(mates[lun], kinds, mate_entries[lun], 16'h0000, 1);
    doorbell_holds--;
    doorbell();

    pairs_blocker(SLD2_PAIR_CH, 0, 0, blocker);
    for (int n = 0; n < 2; n++) begin
      halves[n].opcode = OPC_READ;
      halves[n].flags[FLAG_MULTI_PLANE] = 1'b1;
      soft_kinds(kinds, n ? 16'h0300 : 16'h0030);
      soft_inject(halves[n], kinds);
    end
    pairs_submit_two(halves[0], halves[1], half_entries[0], half_entries[1]);
    foreach (half_entries[n]) soft_expect(half_entries[n], 16'h0000, 1);
    pairs_queued_behind(SLD2_PAIR_CH, 0, 0, "soft pair behind an erase");
    check(owner_running(SLD2_OWNER_CH), "the store owner ended its strobes before the other reads were queued");

    owner_done(SLD2_OWNER_CH, owner, owner_entry);
    foreach (mate_entries[n]) begin
      wait_done(mate_entries[n], 1_500_000);
      check(mate_entries[n].got_status == ST_SUCCESS, $sformatf("read of CE mate lun %0d ended %s", n,
                                                                status_name(mate_entries[n].got_status)));
      check_soft_info(mate_entries[n], 1'b1, "CE mate");
      soft_counted(mate_entries[n]);
      clear_errors(mates[n]);
    end
    foreach (half_entries[n]) begin
      wait_done(half_entries[n], 1_500_000);
      check(half_entries[n].got_status == ST_SUCCESS, $sformatf("half %0d of the soft pair ended %s", n,
                                                                status_name(half_entries[n].got_status)));
      check_soft_info(half_entries[n], 1'b1, "pair half");
      soft_counted(half_entries[n]);
      clear_errors(halves[n]);
    end
    wait_done(blocker, 400_000);
    wait_entry0(SLD2_MATES_CH, 0, 0, "CE mates");
    wait_entry0(SLD2_MATES_CH, 0, 1, "CE mates");
    wait_entry0(SLD2_PAIR_CH, 0, 0, "soft pair");
    hit("soft_ld2");
    soft_finish();
  endtask

  localparam int unsigned SSQ_OWNER_CH = 0;
  localparam int unsigned SSQ_READS = 3;

  // Three reads on other channels raise their store requests one after another while channel 0
  // owns the store, so that all three wait at once. Their loops must follow in request order.
  static task test_soft_store_queue();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t owner;
    pnf_desc_t pages[SSQ_READS];
    pnf_expect owner_entry;
    pnf_expect reads[SSQ_READS];
    pnf_expect e;
    pnf_nand_event_t found[$];
    bit [7:0] want[$];
    longint unsigned center_at[SSQ_READS + 1];
    longint unsigned last_strobe_at[SSQ_READS + 1];
    soft_start();
    soft_channel(SSQ_OWNER_CH, 1, SOFT_LEN_MAX);
    for (int n = 0; n < SSQ_READS; n++) begin
      soft_channel(n + 1, 1, SOFT_LEN_MAX);
      pages[n] = make_desc(OPC_PROGRAM, n + 1, 0, 0, 81 + n, 0, ECC_LDPC, n % 2);
      ldpc_program(pages[n], e);
    end
    soft_owner(SSQ_OWNER_CH, 80, owner, owner_entry);

    // requests raised in channel order
    soft_kinds(kinds, 16'h0003);
    for (int n = 0; n < SSQ_READS; n++) begin
      int first = pnf_ldpc_job_pkg::pnf_ldpc_jobs::next_number();
      start_log(n + 1, 0);
      soft_submit(pages[n], kinds, reads[n], 16'h0000, 1);
      wait_retry_jobs(n + 1, first, 2, $sformatf("read of ch %0d", n + 1));
      clocks(2000);
    end
    check(owner_running(SSQ_OWNER_CH), "the store owner ended its strobes before the three reads waited");

    // every loop whole, in the order of the requests
    wait_done(owner_entry, 1_500_000);
    offset_writes(SSQ_OWNER_CH, 0, found);
    center_at[0] = (found.size() > 1 + SOFT_LEN_MAX) ? found[1].at : 0;
    last_strobe_at[0] = (found.size() > 1 + SOFT_LEN_MAX) ? found[1 + SOFT_LEN_MAX].at : 0;
    owner_done(SSQ_OWNER_CH, owner, owner_entry);
    for (int n = 0; n < SSQ_READS; n++) begin
      int unsigned ch = n + 1;
      string what = $sformatf("read of ch %0d", ch);
      wait_done(reads[n], 1_500_000);
      check(reads[n].got_status == ST_SUCCESS, $sformatf("%s ended %s", what, status_name(reads[n].got_status)));
      check_soft_info(reads[n], 1'b1, what);
      soft_counted(reads[n]);
      soft_offsets(1, SOFT_LEN_MAX, 1'b1, want);
      wait_offset_writes(ch, 0, want.size());
      check_soft_writes(ch, 0, channel_epoch[ch], want, what);
      wait_entry0(ch, 0, 0, what);
      offset_writes(ch, 0, found);
      center_at[ch] = (found.size() > 1 + SOFT_LEN_MAX) ? found[1].at : 0;
      last_strobe_at[ch] = (found.size() > 1 + SOFT_LEN_MAX) ? found[1 + SOFT_LEN_MAX].at : 0;
      tb_top.targets[ch][0].log_events = 1'b0;
      clear_errors(pages[n]);
    end
    for (int ch = 1; ch <= SSQ_READS; ch++) begin
      check(center_at[ch] > last_strobe_at[ch - 1],
            $sformatf("the soft loop of ch %0d began at %0d, before the loop of ch %0d wrote its last strobe at %0d", ch,
                      center_at[ch], ch - 1, last_strobe_at[ch - 1]));
    end
    hit("soft_store_queue");
    soft_finish();
  endtask

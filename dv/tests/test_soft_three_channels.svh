  // The soft loops of three channels asking at once must not overlap: each loop's strobe writes,
  // from its center entry to its last strobe, end before the next loop's center write.
  static task test_soft_three_channels();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t soft_pages[3];
    pnf_expect soft_reads[3];
    pnf_expect others[$];
    pnf_expect e;
    longint unsigned first_at[3];
    longint unsigned last_at[3];
    int order[3];
    soft_start();
    for (int n = 0; n < 3; n++) begin
      int unsigned ch = n + 1;
      pnf_desc_t bystander = make_desc(OPC_PROGRAM, ch, 1, 0, 40, 0, ECC_LDPC, 1'b1);
      soft_channel(ch, 1, SOFT_LEN_MAX);
      soft_pages[n] = make_desc(OPC_PROGRAM, ch, 0, 0, 30 + n, 0, ECC_LDPC, n % 2);
      ldpc_program(soft_pages[n], e);
      ldpc_program(bystander, e);
      start_log(ch, 0);
    end

    soft_kinds(kinds, 16'h00FF);
    doorbell_holds++;
    for (int n = 0; n < 3; n++) soft_submit(soft_pages[n], kinds, soft_reads[n], 16'h0000, 1);
    doorbell_holds--;
    doorbell();

    // a read and a program on the other luns of each channel meanwhile
    for (int n = 0; n < 3; n++) begin
      int unsigned ch = n + 1;
      submit(make_desc(OPC_READ, ch, 1, 0, 40, 0, ECC_LDPC, 1'b1), e);
      others.push_back(e);
      submit(make_desc(OPC_PROGRAM, ch, 1, 1, 41, 0, ECC_LDPC, 1'b0), e);
      others.push_back(e);
    end
    foreach (soft_reads[n]) wait_done(soft_reads[n], 1_200_000);
    foreach (others[i]) begin
      wait_done(others[i], 400_000);
      check(others[i].got_status == ST_SUCCESS, $sformatf("cid %0d beside the soft loops ended %s", others[i].desc.cid,
                                                           status_name(others[i].got_status)));
    end

    for (int n = 0; n < 3; n++) begin
      int unsigned ch = n + 1;
      pnf_nand_event_t found[$];
      bit [7:0] want[$];
      string what = $sformatf("soft read of ch %0d", ch);
      check(soft_reads[n].got_status == ST_SUCCESS, $sformatf("%s ended %s", what, status_name(soft_reads[n].got_status)));
      check_soft_info(soft_reads[n], 1'b1, what);
      soft_counted(soft_reads[n]);
      soft_offsets(1, SOFT_LEN_MAX, 1'b1, want);
      wait_offset_writes(ch, 0, want.size());
      check_soft_writes(ch, 0, channel_epoch[ch], want, what);
      offset_writes(ch, 0, found);
      first_at[n] = (found.size() > 1 + SOFT_LEN_MAX) ? found[1].at : 0;
      last_at[n] = (found.size() > 1 + SOFT_LEN_MAX) ? found[1 + SOFT_LEN_MAX].at : 0;
      order[n] = n;
      tb_top.targets[ch][0].log_events = 1'b0;
      clear_errors(soft_pages[n]);
    end
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 2 - i; j++) begin
        if (first_at[order[j]] > first_at[order[j + 1]]) begin
          int swap = order[j];
          order[j] = order[j + 1];
          order[j + 1] = swap;
        end
      end
    end
    for (int i = 1; i < 3; i++) begin
      check(first_at[order[i]] > last_at[order[i - 1]],
            $sformatf("the soft loop of ch %0d began at %0d, before the loop of ch %0d wrote its last strobe at %0d",
                      order[i] + 1, first_at[order[i]], order[i - 1] + 1, last_at[order[i - 1]]));
    end
    note($sformatf("soft loops in the order of channels %0d, %0d and %0d", order[0] + 1, order[1] + 1, order[2] + 1));
    hit("soft_three_channels");
    soft_finish();
  endtask

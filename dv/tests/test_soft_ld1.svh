  localparam int unsigned SLD1_CH = 3;

  // Every word of every slot holds strobe-only flips, so every strobe differs from the center read
  // in every word, and a soft job that wrote only its changed words would leave strobe data behind.
  static task test_soft_ld1();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_expect e;
    soft_start();
    soft_channel(SLD1_CH, 1, SOFT_LEN_MAX);
    for (int k = 0; k < SLOTS_PER_PAGE; k++) begin
      bit wrong [int unsigned];
      bit marginal [int unsigned];
      bit [WORDS_PER_SLOT-1:0] words = '0;
      soft_error_set(SOFT_MARGINAL, k, wrong, marginal);
      foreach (marginal[j]) words[soft_slot_bit(j) / WORD_BITS] = 1'b1;
      check(&words, $sformatf("slot %0d has strobe-only flips in words %09h, expected every word", k, words));
    end

    soft_kinds(kinds, 16'hFFFF, 16'h0000, SOFT_MARGINAL);
    soft_read(make_desc(OPC_PROGRAM, SLD1_CH, 0, 0, 17, 0, ECC_LDPC, 1'b1), kinds, 16'h0000, 1, SOFT_LEN_MAX,
              "strobe data differ from the center read in every word", e);
    check(e.got_status == ST_SUCCESS, $sformatf("LD-1 read ended %s", status_name(e.got_status)));
    hit("soft_ld1");
    soft_finish();
  endtask

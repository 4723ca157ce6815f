  localparam int unsigned SSOFT_CH = 1;
  localparam int unsigned SSOFT_RETRY_LEN = 1;

  // soft tables in the shadow bank of the channel, entry 0 of the retry table at SOFT_ENTRY0
  static task stream_soft_bank(int unsigned ch);
    bit [7:0] offsets[$];
    logic [31:0] value;
    for (int ce = 0; ce < 2; ce++) begin
      no_suspension(ch, ce);
      for (int lun = 0; lun < 2; lun++) begin
        ladder(offsets, 7, 8'h00, 8'hF0);
        offsets[0] = SOFT_ENTRY0;
        load_retry_table(ch, ce, lun, offsets);
        for (int k = 0; k < 8; k++) reg_write(shadow_reg(ch, BANK_SOFT + 20'(32 * (2 * ce + lun) + 4 * k)), k);
      end
    end
    set_retry_length(ch, SSOFT_RETRY_LEN);
    reg_read(shadow_reg(ch, BANK_LDPC_CFG), value);
    reg_write(shadow_reg(ch, BANK_LDPC_CFG), (value & ~32'h0700_0000) | (SOFT_LEN_MAX << 24));
    reg_write(shadow_reg(ch, BANK_SOFT_MAG), SOFT_MAG_RESET);
    commit_channel(ch);
  endtask

  static task stream_soft_read(pnf_desc_t desc, bit [15:0] recover, bit [15:0] failing, string what);
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_expect e;
    run_wait(desc, e);
    check(e.got_status == ST_SUCCESS, $sformatf("%s: LDPC program gave %s", what, status_name(e.got_status)));
    if (e.got_status == ST_SUCCESS) ldpc_record_program(desc);
    desc.opcode = OPC_READ;
    soft_kinds(kinds, recover, failing);
    soft_inject(desc, kinds);
    start_log(desc.ch, desc.ce);
    submit(desc, e);
    soft_expect(e, failing, SSOFT_RETRY_LEN);
    wait_done(e, 900_000);
    check(e.got_status == ((failing != 0) ? ST_UNCORRECTABLE : ST_SUCCESS),
          $sformatf("%s: read ended %s", what, status_name(e.got_status)));
    wait_offset_writes(desc.ch, desc.ce, SSOFT_RETRY_LEN + SOFT_LEN_MAX + 2);
    check(read_offset_of(desc) == SOFT_ENTRY0, $sformatf("%s: read offset %02h after the loop, expected entry 0 (%02h)",
                                                         what, read_offset_of(desc), SOFT_ENTRY0));
    tb_stream_top.targets[desc.ch][desc.ce].log_events = 1'b0;
    clear_errors(desc);
  endtask

  static function bit [7:0] read_offset_of(pnf_desc_t desc);
    return tb_stream_top.targets[desc.ch][desc.ce].lun[desc.lun].features[8'h89][7:0];
  endfunction

  // soft recovery while the host holds back read data and completions, with traffic on the other
  // channels
  static task test_stream_soft();
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    rdata_stall_pct = 40;
    cmpl_stall_pct = 40;
    bring_up();
    soft_require();
    read_epochs();
    stream_soft_bank(SSOFT_CH);
    side_traffic_start(SSOFT_CH);

    stream_soft_read(make_desc(OPC_PROGRAM, SSOFT_CH, 0, 0, 20, 0, ECC_LDPC, 1'b1), 16'hF00F, 16'h0000,
                     "soft recovery of eight slots");
    stream_soft_read(make_desc(OPC_PROGRAM, SSOFT_CH, 1, 1, 21, 0, ECC_LDPC, 1'b0), 16'h00F0, 16'h0100,
                     "soft loop with one slot beyond the strobes");
    side_traffic_stop();
    wait_quiet();
    reg_expect(lun_reg(SSOFT_CH, 0, 0, LUN_SOFT), 32'h1, 32'hFFFF, "LUN_SOFT after one soft recovery");
    reg_expect(lun_reg(SSOFT_CH, 1, 1, LUN_SOFT), 32'h0, 32'hFFFF, "LUN_SOFT after a soft loop that failed");
    hit("stream_soft");
    check_error_counts();
    check_tags_free();
  endtask

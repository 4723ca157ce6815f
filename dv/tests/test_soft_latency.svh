  localparam int unsigned SLAT_CH = 0;

  // six strobes and sixteen failed slots at the requirements' array-read time
  static task test_soft_latency();
    soft_kind_e kinds[SLOTS_PER_PAGE];
    pnf_desc_t desc = make_desc(OPC_PROGRAM, SLAT_CH, 0, 0, 80, 0, ECC_LDPC, 1'b1);
    pnf_expect e;
    pnf_nand_event_t found[$];
    longint unsigned submitted_at;
    longint unsigned center_at;
    soft_start(4000);
    soft_channel(SLAT_CH, 0, SOFT_LEN_MAX);
    ldpc_program(desc, e);
    start_log(SLAT_CH, 0);
    soft_kinds(kinds, 16'hFFFF);
    submitted_at = tb_top.cycle;
    soft_submit(desc, kinds, e, 16'h0000, 0);
    wait_soft_step(SLAT_CH, 0, 0, 0, "soft latency");
    center_at = tb_top.cycle;
    wait_done(e, 1_500_000);
    check(e.got_status == ST_SUCCESS, $sformatf("soft latency read ended %s", status_name(e.got_status)));
    soft_counted(e);
    offset_writes(SLAT_CH, 0, found);
    for (int k = 1; k < found.size() && k <= SOFT_LEN_MAX; k++) begin
      note($sformatf("soft step %0d began %0d model clocks after step %0d", k, found[k].at - found[k - 1].at, k - 1));
    end
    $display("SOFT_LATENCY ch %0d: %0d clocks from the center feature write to the completion, %0d from the submission (tR 4000, %0d strobes, 16 slots)",
             SLAT_CH, e.completed_cycle - center_at, e.completed_cycle - submitted_at, SOFT_LEN_MAX);
    tb_top.targets[SLAT_CH][0].log_events = 1'b0;
    clear_errors(desc);
    soft_finish();
  endtask

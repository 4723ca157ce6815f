  localparam int unsigned TT_CH = 1;
  localparam int unsigned TT_T_WB = 150;
  localparam int unsigned TT_T_RR = 200;

  static function pnf_profile_t ready_busy_profile();
    pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
    profile.t_wb = 16'(TT_T_WB);
    profile.t_rr = 16'(TT_T_RR);
    return profile;
  endfunction

  // program and read LUN 0 alone, so that ready comes from R/B#, then both LUNs of the CE at once
  static task test_trr_twb();
    pnf_expect lone;
    pnf_expect mates[$];
    pnf_expect e;
    longint unsigned ready_before;
    longint unsigned busy_before;
    longint unsigned lone_ready;
    longint unsigned lone_busy;

    hold_reset();
    set_nand_times(3000, 5000, 8000);
    bring_up();
    commit_profile(TT_CH, ready_busy_profile());

    // ready from R/B#
    ready_before = tb_top.rr_checks[TT_CH];
    busy_before = tb_top.wb_checks[TT_CH];
    run_one(make_desc(OPC_PROGRAM, TT_CH, 0, 0, 30, 2, 9), lone);
    run_one(make_desc(OPC_READ, TT_CH, 0, 0, 30, 2, 9), lone);
    clocks(2);
    lone_ready = tb_top.rr_checks[TT_CH] - ready_before;
    lone_busy = tb_top.wb_checks[TT_CH] - busy_before;
    note($sformatf("ch %0d lone program and read: %0d t_rr and %0d t_wb gaps checked", TT_CH, lone_ready,
                   lone_busy));
    check(lone_ready >= 1, $sformatf("the lone read gave %0d checked t_rr gaps, expected at least 1", lone_ready));
    check(lone_busy >= 2, $sformatf("the lone program and read gave %0d checked t_wb gaps, expected at least 2",
                                    lone_busy));

    // ready from 78h polls while the mate LUN waits too
    busy_before = tb_top.wb_checks[TT_CH];
    for (int lun = 0; lun < 2; lun++) begin
      submit(make_desc(OPC_PROGRAM, TT_CH, 1, lun, 31, 4, 9), e);
      mates.push_back(e);
    end
    foreach (mates[i]) wait_done(mates[i]);
    mates.delete();
    for (int lun = 0; lun < 2; lun++) begin
      submit(make_desc(OPC_READ, TT_CH, 1, lun, 31, 4, 9), e);
      mates.push_back(e);
    end
    foreach (mates[i]) wait_done(mates[i]);
    wait_quiet();
    check(tb_top.wb_checks[TT_CH] - busy_before >= 4,
          $sformatf("the programs and reads of two LUNs gave %0d checked t_wb gaps, expected at least 4",
                    tb_top.wb_checks[TT_CH] - busy_before));
    check_ring_idle();
  endtask

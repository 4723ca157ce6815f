  localparam int unsigned SPT_ROUNDS = 3;
  localparam int unsigned SPT_ERASE_CLOCKS = 30_000;
  localparam int unsigned SPT_HELD_COMMANDS = 300;

  // clocks in which a stream transfer was offered and not taken
  static longint unsigned spt_cmd_held;
  static longint unsigned spt_wdata_held;
  static longint unsigned spt_rdata_held;
  static longint unsigned spt_cmpl_held;
  static bit spt_count_stop;

  static task spt_count();
    spt_cmd_held = 0;
    spt_wdata_held = 0;
    spt_rdata_held = 0;
    spt_cmpl_held = 0;
    while (!spt_count_stop) begin
      @(posedge tb_stream_top.clk);
      if (!tb_stream_top.rst_n) continue;
      if (tb_stream_top.s_cmd_tvalid && !tb_stream_top.s_cmd_tready) spt_cmd_held++;
      if (tb_stream_top.s_wdata_tvalid && !tb_stream_top.s_wdata_tready) spt_wdata_held++;
      if (tb_stream_top.m_rdata_tvalid && !tb_stream_top.m_rdata_tready) spt_rdata_held++;
      if (tb_stream_top.m_cmpl_tvalid && !tb_stream_top.m_cmpl_tready) spt_cmpl_held++;
    end
  endtask

  // Programs and read-backs on every channel with the host stalling every stream at random, then more
  // commands than tags, while the stream inputs reach the top half a clock late.
  static task test_stream_port_timing();
    string moves = "";
    tb_stream_top.port_skew = 1'b1;
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    cmd_gap_pct = 20;
    wdata_gap_pct = 20;
    rdata_stall_pct = 40;
    cmpl_stall_pct = 40;
    bring_up();
    spt_count_stop = 1'b0;
    fork
      spt_count();
    join_none

    for (int round = 0; round < SPT_ROUNDS; round++) begin
      pnf_expect e;
      for (int ce = 0; ce < NUM_CE; ce++) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          int unsigned n = (round * NUM_CE + ce) * NUM_CH + ch;
          pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, ce, round % 2, 40 + round, 0,
                                      (n % 3 == 0) ? ECC_LDPC : 1 + n % T_LEVEL_MAX, n % 2);
          submit(desc, e);
          desc.opcode = OPC_READ;
          submit(desc, e);
        end
      end
      wait_quiet();
    end

    // more READ_IDs than tags behind long erases, so that s_cmd_tready falls with a descriptor offered
    set_nand_times(1000, 2000, SPT_ERASE_CLOCKS);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pnf_expect e;
      for (int lun = 0; lun < 2; lun++) submit(make_desc(OPC_ERASE, ch, 0, lun, 50), e);
    end
    for (int n = 0; n < SPT_HELD_COMMANDS; n++) begin
      pnf_expect e;
      submit(make_desc(OPC_READ_ID, n % NUM_CH, 0, (n / NUM_CH) % 2), e);
    end
    wait_quiet();
    check_tags_free();
    spt_count_stop = 1'b1;
    clocks(2);

    note($sformatf("stream ports: offered and not taken in %0d clocks on s_cmd, %0d on s_wdata, %0d on m_rdata and %0d on m_cmpl",
                   spt_cmd_held, spt_wdata_held, spt_rdata_held, spt_cmpl_held));
    check(spt_rdata_held != 0 && spt_cmpl_held != 0, "the host held off read data and completions");
    check(spt_cmd_held != 0 && spt_wdata_held != 0, "the top held off descriptors and write data");
    foreach (tb_stream_top.port_timing_moves[name]) begin
      moves = {moves, $sformatf(" %s (%0d)", name, tb_stream_top.port_timing_moves[name])};
    end
    check(tb_stream_top.port_timing_errors == 0,
          $sformatf("%0d changes of top outputs away from the rising edge, with the inputs half a clock late:%s",
                    tb_stream_top.port_timing_errors, moves));
  endtask

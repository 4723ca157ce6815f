  // forget every command in flight; their programs and erases may or may not have happened
  static function void abandon_outstanding();
    foreach (cid_live[cid]) begin
      pnf_expect e = ref_model.by_cid[cid];
      ref_model.resolve(e, ST_TIMEOUT);
      e.completed = 1'b1;
    end
    cid_live.delete();
    outstanding = 0;
  endfunction

  // accesses offered in the first clock after reset are held and accepted after the bank loads
  static task first_clock_accesses();
    longint unsigned released;
    longint unsigned write_done;
    longint unsigned read_done;
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    logic [31:0] read_data;

    released = tb_top.cycle;
    tb_top.rst_n <= 1'b1;
    fork
      begin
        tb_top.u_axil.write_now(REG_IRQ_TIMER, 32'h0000_1234, 4'hF, write_resp);
        write_done = tb_top.cycle;
      end
      begin
        tb_top.u_axil.read_now(REG_GLOBAL_STATUS, read_data, read_resp);
        read_done = tb_top.cycle;
      end
      begin
        #1;
        check_quiet_outputs("in the first clock after a reset under traffic");
      end
      begin
        longint unsigned first_ready = 0;
        while (first_ready == 0) begin
          @(posedge tb_top.clk);
          if (tb_top.s_axil_awready || tb_top.s_axil_wready || tb_top.s_axil_arready) first_ready = tb_top.cycle;
          if (tb_top.m_axi_arvalid || tb_top.m_axi_awvalid) fail("host memory master active before the rings were set up");
        end
        check(first_ready - released >= 258, $sformatf("configuration slave ready %0d clocks after reset, expected 258 or more",
                                                       first_ready - released));
      end
    join
    check(write_resp == 2'b00 && read_resp == 2'b00, "first-clock write and read respond OKAY");
    check(read_data == 32'h0100_0001, $sformatf("first-clock read of GLOBAL_STATUS returns %08h, expected 01000001h",
                                                read_data));
    check(write_done - released >= 258 && read_done - released >= 258,
          $sformatf("first-clock accesses finished %0d and %0d clocks after reset, not before the bank loaded",
                    write_done - released, read_done - released));
    note($sformatf("first-clock write answered after %0d clocks, read after %0d", write_done - released,
                   read_done - released));
    reg_expect(REG_IRQ_TIMER, 32'h0000_1234, '1, "IRQ_TIMER written in the first clock");
    reg_write(REG_IRQ_TIMER, 0);
  endtask

  static task reset_round(int unsigned round);
    pnf_expect e;

    // traffic on every channel, then reset part way through
    fork
      begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          fork
            automatic int unsigned channel = ch;
            for (int n = 0; n < 6; n++) random_command(channel, n);
          join_none
        end
        wait fork;
      end
    join
    clocks(2000 + $urandom_range(20_000));
    note($sformatf("reset %0d with %0d commands outstanding", round, outstanding));
    stop_poller();
    tb_top.rst_n = 1'b0;
    clocks(3);
    check_quiet_outputs("during a reset under traffic");
    abandon_outstanding();
    clocks(10);
    first_clock_accesses();
    wait_init();
    ring_setup(32, 32);
    start_poller();
  endtask

  static task test_reset();
    pnf_expect e;
    hold_reset();
    set_nand_times(1500, 2500, 5000);
    fresh_state();
    wait_init();
    ring_setup(32, 32);
    start_poller();
    for (int round = 0; round < 3; round++) reset_round(round);

    // everything that completed before the resets reads back
    foreach (written[i]) begin
      pnf_desc_t desc = written[i].desc;
      desc.opcode = OPC_READ;
      desc.flags[FLAG_SG] = 1'b0;
      desc.sg_count = 0;
      desc.data_ptr = 0;
      desc.meta_ptr = 0;
      submit(desc, e);
    end
    random_traffic(4);
    wait_quiet(400_000);
    check_ring_idle();
  endtask

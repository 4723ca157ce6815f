  localparam int unsigned PT_ROUNDS = 3;

  // read beats and write responses at the host port, by client (top bit of the ID)
  static longint unsigned port_r_taken [2];
  static longint unsigned port_r_held [2];
  static longint unsigned port_b_taken [2];
  static longint unsigned port_b_held [2];
  static bit port_count_stop;

  static task port_count();
    foreach (port_r_taken[c]) begin
      port_r_taken[c] = 0;
      port_r_held[c] = 0;
      port_b_taken[c] = 0;
      port_b_held[c] = 0;
    end
    while (!port_count_stop) begin
      @(posedge tb_top.clk);
      if (!tb_top.rst_n) continue;
      if (tb_top.m_axi_rvalid) begin
        if (tb_top.m_axi_rready) port_r_taken[tb_top.m_axi_rid[AXI_ID_W-1]]++;
        else port_r_held[tb_top.m_axi_rid[AXI_ID_W-1]]++;
      end
      if (tb_top.m_axi_bvalid) begin
        if (tb_top.m_axi_bready) port_b_taken[tb_top.m_axi_bid[AXI_ID_W-1]]++;
        else port_b_held[tb_top.m_axi_bid[AXI_ID_W-1]]++;
      end
    end
  endtask

  static function string port_moves_text();
    string text = "";
    foreach (tb_top.port_timing_moves[name]) text = {text, $sformatf(" %s (%0d)", name, tb_top.port_timing_moves[name])};
    return text;
  endfunction

  // Programs and read-backs on every channel, LDPC and BCH, with SG lists, while the interconnect
  // answers at once. The staging of a program contends with its own encoder jobs for the page buffer,
  // so the data mover's read buffer fills while the ring interface keeps fetching.
  static task test_port_timing();
    pnf_expect waiting[$];
    pnf_expect e;
    tb_top.port_skew = 1'b1;
    hold_reset();
    set_nand_times(1000, 2000, 3000);
    host_mem.quiet();
    host_mem.reorder = 1'b1;
    host_mem.b_stall_pct = 20;
    bring_up();
    port_count_stop = 1'b0;
    fork
      port_count();
    join_none

    for (int round = 0; round < PT_ROUNDS; round++) begin
      for (int ce = 0; ce < 2; ce++) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          int unsigned n = (round * 2 + ce) * NUM_CH + ch;
          pnf_desc_t desc = make_desc(OPC_PROGRAM, ch, ce, round % 2, 40 + round, 0,
                                      (n % 3 == 0) ? ECC_LDPC : 1 + n % T_LEVEL_MAX, n % 2);
          submit(desc, e, null, 1 + n % 8);
          waiting.push_back(e);
          desc.opcode = OPC_READ;
          submit(desc, e, null, n % 5);
          waiting.push_back(e);
        end
      end
      foreach (waiting[i]) wait_done(waiting[i], 400_000);
      waiting.delete();
    end
    wait_quiet(200_000);
    check_ring_idle();
    port_count_stop = 1'b1;
    clocks(2);

    note($sformatf("host port: read beats taken %0d and %0d, held %0d and %0d clocks; write responses taken %0d and %0d, held %0d and %0d clocks (ring interface and data mover)",
                   port_r_taken[0], port_r_taken[1], port_r_held[0], port_r_held[1], port_b_taken[0],
                   port_b_taken[1], port_b_held[0], port_b_held[1]));
    check(port_r_taken[0] != 0 && port_r_taken[1] != 0 && port_b_taken[0] != 0 && port_b_taken[1] != 0,
          "both clients took read beats and write responses");
    check(port_r_held[0] + port_r_held[1] != 0,
          "the top held off a read beat at least once, so that a client's read buffer was full");
    if (port_r_held[1] != 0) hit("port_timing_data_mover_held");
    if (port_r_held[0] != 0) hit("port_timing_ring_held");
    check(tb_top.port_timing_errors == 0,
          $sformatf("%0d changes of top outputs away from the rising edge, with the inputs half a clock late:%s",
                    tb_top.port_timing_errors, port_moves_text()));
  endtask

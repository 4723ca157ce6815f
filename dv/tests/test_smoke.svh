  // outputs while rst_n is low and in the first clock after it rises
  static function void check_quiet_outputs(string when);
    bit ok = 1'b1;
    ok &= !tb_top.s_axil_awready && !tb_top.s_axil_wready && !tb_top.s_axil_arready;
    ok &= !tb_top.s_axil_bvalid && !tb_top.s_axil_rvalid;
    ok &= !tb_top.m_axi_awvalid && !tb_top.m_axi_wvalid && !tb_top.m_axi_arvalid;
    ok &= !tb_top.irq;
    check(ok, $sformatf("AXI valid and ready outputs and irq are low %s", when));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check(tb_top.phy_ce_n[ch] == '1 && !tb_top.phy_cle[ch] && !tb_top.phy_ale[ch] && tb_top.phy_we_n[ch]
            && tb_top.phy_re_n[ch] && !tb_top.phy_dq_oe[ch] && !tb_top.phy_dq_out_valid[ch]
            && !tb_top.phy_phase_start[ch] && tb_top.phy_cyc_type[ch] == CYC_IDLE && tb_top.phy_phase[ch] == 0,
            $sformatf("channel %0d PHY pins are in the unqueued state %s", ch, when));
    end
  endfunction

  static task check_bank_reset_values(int unsigned ch, bit active);
    for (int cyc = 0; cyc < NUM_CYC_TYPES; cyc++) begin
      for (int ph = 0; ph < NUM_PHASES; ph++) begin
        logic [19:0] offset = phase_reg(cyc, ph);
        reg_expect(active ? active_reg(ch, offset) : shadow_reg(ch, offset), reset_phase(cyc, ph), 32'h3FFF,
                   $sformatf("ch %0d %s PHASE[%0d][%0d]", ch, active ? "active" : "shadow", cyc, ph));
      end
    end
    begin
      pnf_profile_t profile = pnf_seq_default_pkg::default_profile();
      logic [19:0] base = active ? active_reg(ch, 0) : shadow_reg(ch, 0);
      reg_expect(base + BANK_T_WB, profile.t_wb, 32'hFFFF, "T_WB");
      reg_expect(base + BANK_T_WHR, profile.t_whr, 32'hFFFF, "T_WHR");
      reg_expect(base + BANK_T_ADL, profile.t_adl, 32'hFFFF, "T_ADL");
      reg_expect(base + BANK_T_CCS, profile.t_ccs, 32'hFFFF, "T_CCS");
      reg_expect(base + BANK_T_RR, profile.t_rr, 32'hFFFF, "T_RR");
      reg_expect(base + BANK_POLL, profile.poll_interval, 32'hFFFF, "POLL_INTERVAL");
      reg_expect(base + BANK_ADDR_FORMAT, 32'h0000_0C08, 32'h1F0F, "ADDR_FORMAT");
      reg_expect(base + BANK_SUSP_BIT, profile.susp_bit, 32'h7, "SUSP_BIT");
      reg_expect(base + BANK_RETRY_LEN, 0, 32'hF, "RETRY_LEN");
      for (int c = 0; c < NUM_TO_CLASSES; c++) begin
        reg_expect(base + BANK_TIMEOUT + 4 * c, reset_timeout(c), 32'hFF_FFFF, $sformatf("TIMEOUT[%0d]", c));
      end
      for (int ep = 0; ep < NUM_ENTRIES; ep++) begin
        reg_expect(base + BANK_ENTRY + 4 * ep, reset_entry(ep), 32'h8000_017F, $sformatf("ENTRY[%0d]", ep));
      end
      for (int pc = 0; pc < SEQ_DEPTH; pc++) begin
        reg_expect(base + BANK_SEQ + 4 * pc, reset_mi(pc), '1, $sformatf("SEQ[%0d]", pc));
      end
      for (int lun = 0; lun < LUNS_PER_CH; lun += 5) begin
        reg_expect(base + BANK_RETRY + 20'h40 * lun, 0, '1, $sformatf("RETRY[%0d][0]", lun));
      end
    end
  endtask

  static task test_smoke();
    pnf_expect e;
    logic [31:0] value;

    // reset values of the pins
    tb_top.rst_n = 1'b0;
    clocks(5);
    check_quiet_outputs("during reset");
    check(tb_top.phy_wp_n == '0, "phy_wp_n is low during reset");
    tb_top.rst_n <= 1'b1;
    @(posedge tb_top.clk);
    #1;
    check_quiet_outputs("in the first clock after reset");

    // keystream example of the specification
    begin
      bit [31:0] seed = slot_seed(24'h0, 0);
      bit [31:0] first = keystream_advance(seed);
      bit [31:0] second = keystream_advance(first);
      check(seed == 32'h9E37_7901 && first == 32'h6ED2_1D8E && second == 32'hBEF7_3DD3,
            $sformatf("testbench keystream gives %08h %08h %08h", seed, first, second));
    end

    // global registers
    reg_expect(REG_GLOBAL_STATUS, 32'h0100_0001, 32'h01FF_000F, "GLOBAL_STATUS before the reset programs end");
    wait_init();
    reg_expect(REG_ID, ID_VALUE, '1, "ID");
    reg_expect(REG_GEOMETRY, GEOMETRY_RING, '1, "GEOMETRY");
    reg_expect(REG_GLOBAL_STATUS, 32'h0100_0003, '1, "GLOBAL_STATUS");
    begin
      logic [19:0] zero_regs[$] = '{REG_SQ_BASE_LO, REG_SQ_BASE_HI, REG_SQ_SIZE, REG_SQ_TAIL, REG_SQ_HEAD,
                                    REG_CQ_BASE_LO, REG_CQ_BASE_HI, REG_CQ_SIZE, REG_CQ_HEAD, REG_CQ_TAIL,
                                    REG_IRQ_CTRL, REG_IRQ_TIMER, REG_IRQ_STATUS};
      foreach (zero_regs[i]) reg_expect(zero_regs[i], 0, '1, $sformatf("global register %03h", zero_regs[i]));
    end

    // channel and lun registers
    for (int ch = 0; ch < NUM_CH; ch++) begin
      reg_expect(ch_reg(ch, CH_CTRL), 32'h0000_FF00, '1, $sformatf("CH_CTRL[%0d]", ch));
      reg_expect(ch_reg(ch, CH_STATUS), 32'h0000_1000, '1, $sformatf("CH_STATUS[%0d]", ch));
      reg_expect(ch_reg(ch, CH_ABORT), 0, '1, $sformatf("CH_ABORT[%0d]", ch));
      for (int ce = 0; ce < NUM_CE; ce++) begin
        for (int lun = 0; lun < 2; lun++) begin
          reg_expect(lun_reg(ch, ce, lun, LUN_LIMITS), 32'h0000_0423, '1, $sformatf("LUN_LIMITS[%0d.%0d.%0d]", ch, ce, lun));
          reg_expect(lun_reg(ch, ce, lun, LUN_STATUS), 0, '1, $sformatf("LUN_STATUS[%0d.%0d.%0d]", ch, ce, lun));
        end
      end
    end

    // banked configuration of the first and last channel
    check_bank_reset_values(0, 1'b1);
    check_bank_reset_values(0, 1'b0);
    check_bank_reset_values(NUM_CH - 1, 1'b1);
    check_bank_reset_values(NUM_CH - 1, 1'b0);

    // refused accesses
    reg_read(20'h000FC, value, 2'b10);
    reg_read(ch_reg(NUM_CH, CH_CTRL), value, 2'b10);
    reg_read(LUN_BASE + LUN_STRIDE * 20'(NUM_CH * 16), value, 2'b10);
    reg_read(20'h08000, value, 2'b10);
    reg_write(REG_ID, 32'h1234_5678, 2'b10);
    reg_write(ch_reg(0, CH_STATUS), 32'h1, 2'b10);
    reg_write(active_reg(0, BANK_T_WB), 32'h7, 2'b10);
    reg_expect(active_reg(0, BANK_T_WB), 32, 32'hFFFF, "active T_WB after a refused write");
    reg_write(REG_SQ_SIZE, 1, 2'b10);
    reg_write(REG_SQ_SIZE, 32769, 2'b10);
    reg_expect(REG_SQ_SIZE, 0, '1, "SQ_SIZE after refused writes");

    // one read id through the rings
    ring_setup(16, 16);
    start_poller();
    submit(make_desc(OPC_READ_ID, 0, 0, 0), e);
    wait_done(e, 50_000);

    // interrupt status counts with the interrupt disabled
    reg_expect(REG_IRQ_STATUS, 1, 32'h1, "IRQ_STATUS.PENDING after one completion");
    check(!tb_top.irq, "irq low while IRQ_CTRL.ENABLE is 0");
    reg_write(REG_IRQ_CTRL, 32'h1);
    clocks(2);
    check(tb_top.irq, "irq high once enabled with the status set");
    reg_write(REG_IRQ_STATUS, 32'h1);
    clocks(2);
    check(!tb_top.irq, "irq low after IRQ_STATUS is cleared");
    reg_write(REG_IRQ_CTRL, 32'h0);

    // coalescing by count, then by the timer
    reg_write(REG_IRQ_CTRL, 32'h0000_0300);
    for (int n = 0; n < 3; n++) begin
      reg_expect(REG_IRQ_STATUS, 0, 32'h1, $sformatf("IRQ_STATUS.PENDING after %0d of 3 completions", n));
      submit(make_desc(OPC_READ_ID, 0, 0, 0), e);
      wait_done(e, 50_000);
    end
    clocks(100);
    reg_expect(REG_IRQ_STATUS, 1, 32'h1, "IRQ_STATUS.PENDING after 3 of 3 completions");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_write(REG_IRQ_CTRL, 32'h0000_0800);
    reg_write(REG_IRQ_TIMER, 3000);
    submit(make_desc(OPC_READ_ID, 0, 0, 0), e);
    wait_done(e, 50_000);
    reg_expect(REG_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS.PENDING before IRQ_TIMER has run out");
    clocks(3200);
    reg_expect(REG_IRQ_STATUS, 1, 32'h1, "IRQ_STATUS.PENDING once IRQ_TIMER has run out");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_write(REG_IRQ_TIMER, 0);
    reg_write(REG_IRQ_CTRL, 32'h0);

    // ring registers are locked after the first tail write
    reg_write(REG_SQ_BASE_LO, 32'h40, 2'b10);
    reg_write(REG_CQ_SIZE, 8, 2'b10);
    reg_write(REG_SQ_TAIL, 16, 2'b10);
    check_ring_idle();
  endtask

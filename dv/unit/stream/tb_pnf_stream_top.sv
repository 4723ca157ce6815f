`timescale 1ns / 1ps

module tb_pnf_stream_top;

  import pnf_pkg::*;

  localparam int unsigned NUM_CH = STREAM_NUM_CH;
  localparam int unsigned NUM_CE = STREAM_NUM_CE;
  localparam int unsigned DESC_BITS = $bits(pnf_desc_t);
  localparam int unsigned CQE_BITS = $bits(pnf_cqe_t);
  localparam int unsigned TUSER_W = TAG_W + 1 + SLOT_W;
  localparam int unsigned PAGE_BEATS = 513;
  localparam int unsigned TIMEOUT = 400000;

  logic clk;
  logic rst_n;

  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [31:0]            s_axil_wdata;
  logic                   s_axil_bvalid;
  logic [1:0]             s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic                   s_axil_rvalid;
  logic [31:0]            s_axil_rdata;
  logic [1:0]             s_axil_rresp;

  logic                 s_cmd_tvalid;
  logic                 s_cmd_tready;
  logic [DESC_BITS-1:0] s_cmd_tdata;
  logic                 s_wdata_tvalid;
  logic                 s_wdata_tready;
  logic [WORD_BITS-1:0] s_wdata_tdata;
  logic                 s_wdata_tlast;
  logic                 m_rdata_tvalid;
  logic                 m_rdata_tready;
  logic [WORD_BITS-1:0] m_rdata_tdata;
  logic [TUSER_W-1:0]   m_rdata_tuser;
  logic                 m_rdata_tlast;
  logic                 m_cmpl_tvalid;
  logic                 m_cmpl_tready;
  logic [CQE_BITS-1:0]  m_cmpl_tdata;
  logic                 irq;

  logic          [NUM_CH-1:0][NUM_CE-1:0]  phy_ce_n;
  logic          [NUM_CH-1:0]              phy_cle;
  logic          [NUM_CH-1:0]              phy_ale;
  logic          [NUM_CH-1:0]              phy_we_n;
  logic          [NUM_CH-1:0]              phy_re_n;
  logic          [NUM_CH-1:0]              phy_wp_n;
  logic          [NUM_CH-1:0]              phy_dq_oe;
  logic          [NUM_CH-1:0][DQ_W-1:0]    phy_dq_out;
  logic          [NUM_CH-1:0]              phy_dq_out_valid;
  logic          [NUM_CH-1:0][DQ_W-1:0]    phy_dq_in;
  logic          [NUM_CH-1:0]              phy_dq_in_valid;
  logic          [NUM_CH-1:0][NUM_CE-1:0]  phy_rb_n;
  logic          [NUM_CH-1:0][EPOCH_W-1:0] phy_epoch;
  pnf_cyc_type_e [NUM_CH-1:0]              phy_cyc_type;
  logic          [NUM_CH-1:0][1:0]         phy_phase;
  logic          [NUM_CH-1:0]              phy_phase_start;

  pnf_stream_top u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_awprot   (3'd0),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wstrb    (4'hF),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (1'b1),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_araddr   ('0),
    .s_axil_arprot   (3'd0),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (1'b1),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .s_cmd_tvalid    (s_cmd_tvalid),
    .s_cmd_tready    (s_cmd_tready),
    .s_cmd_tdata     (s_cmd_tdata),
    .s_wdata_tvalid  (s_wdata_tvalid),
    .s_wdata_tready  (s_wdata_tready),
    .s_wdata_tdata   (s_wdata_tdata),
    .s_wdata_tlast   (s_wdata_tlast),
    .m_rdata_tvalid  (m_rdata_tvalid),
    .m_rdata_tready  (m_rdata_tready),
    .m_rdata_tdata   (m_rdata_tdata),
    .m_rdata_tuser   (m_rdata_tuser),
    .m_rdata_tlast   (m_rdata_tlast),
    .m_cmpl_tvalid   (m_cmpl_tvalid),
    .m_cmpl_tready   (m_cmpl_tready),
    .m_cmpl_tdata    (m_cmpl_tdata),
    .irq             (irq),
    .phy_ce_n        (phy_ce_n),
    .phy_cle         (phy_cle),
    .phy_ale         (phy_ale),
    .phy_we_n        (phy_we_n),
    .phy_re_n        (phy_re_n),
    .phy_wp_n        (phy_wp_n),
    .phy_dq_oe       (phy_dq_oe),
    .phy_dq_out      (phy_dq_out),
    .phy_dq_out_valid(phy_dq_out_valid),
    .phy_dq_in       (phy_dq_in),
    .phy_dq_in_valid (phy_dq_in_valid),
    .phy_rb_n        (phy_rb_n),
    .phy_epoch       (phy_epoch),
    .phy_cyc_type    (phy_cyc_type),
    .phy_phase       (phy_phase),
    .phy_phase_start (phy_phase_start)
  );

  int unsigned     phy_errors[NUM_CH];
  longint unsigned data_beats[NUM_CH];
  longint unsigned cycle;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    pnf_phy_model #(
      .NUM_CE (NUM_CE),
      .CHANNEL(ch)
    ) u_phy (
      .clk             (clk),
      .rst_n           (rst_n),
      .phy_ce_n        (phy_ce_n[ch]),
      .phy_cle         (phy_cle[ch]),
      .phy_ale         (phy_ale[ch]),
      .phy_we_n        (phy_we_n[ch]),
      .phy_re_n        (phy_re_n[ch]),
      .phy_wp_n        (phy_wp_n[ch]),
      .phy_dq_oe       (phy_dq_oe[ch]),
      .phy_dq_out      (phy_dq_out[ch]),
      .phy_dq_out_valid(phy_dq_out_valid[ch]),
      .phy_dq_in       (phy_dq_in[ch]),
      .phy_dq_in_valid (phy_dq_in_valid[ch]),
      .phy_rb_n        (phy_rb_n[ch]),
      .phy_epoch       (phy_epoch[ch]),
      .phy_cyc_type    (phy_cyc_type[ch]),
      .phy_phase       (phy_phase[ch]),
      .phy_phase_start (phy_phase_start[ch])
    );

    always @(posedge clk) begin
      phy_errors[ch] <= u_phy.total_errors();
      data_beats[ch] <= u_phy.din_beats + u_phy.dout_beats;
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  assign s_axil_arvalid = 1'b0;

  task automatic reg_write(int addr, logic [31:0] data);
    bit address_taken;
    bit data_taken;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = AXIL_ADDR_W'(addr);
    s_axil_wvalid = 1'b1;
    s_axil_wdata = data;
    address_taken = 1'b0;
    data_taken = 1'b0;
    while (!(address_taken && data_taken)) begin
      @(posedge clk);
      address_taken |= s_axil_awready;
      data_taken |= s_axil_wready;
      @(negedge clk);
      if (address_taken) s_axil_awvalid = 1'b0;
      if (data_taken) s_axil_wvalid = 1'b0;
    end
    while (!s_axil_bvalid) @(posedge clk);
    if (s_axil_bresp != 2'b00) error($sformatf("register write to %0h answered %0d", addr, s_axil_bresp));
    @(posedge clk);
  endtask

  int errors;
  int passed;
  int failed;

  function automatic void error(string what);
    errors++;
    if (errors <= 20) begin
      $display("%0t error: %s", $time, what);
    end
  endfunction

  function automatic logic [WORD_BITS-1:0] page_word(int cid, int beat);
    logic [WORD_BITS-1:0] value;
    for (int lane = 0; lane < 8; lane++) begin
      value[32*lane+:32] = 32'(cid) * 32'h9E37_79B9 ^ 32'(beat) * 32'h85EB_CA6B ^ 32'(lane * 3);
    end
    return value;
  endfunction

  // host: completion stream
  int       tag_cid[NUM_TAGS];
  int       requests[$];
  int       request_log[$];
  pnf_cqe_t done[int];

  bit full_ready;
  bit page_owed[NUM_TAGS];
  bit wdata_hold;

  initial m_cmpl_tready = 1'b0;
  initial full_ready = 1'b0;
  initial wdata_hold = 1'b0;

  always @(posedge clk) begin
    pnf_cqe_t entry;
    m_cmpl_tready <= full_ready || ($urandom_range(3) != 0);
    if (m_cmpl_tvalid && m_cmpl_tready) begin
      entry = pnf_cqe_t'(m_cmpl_tdata);
      if (entry.status == ST_DATA_REQUEST) begin
        requests.push_back(entry.tag);
        request_log.push_back(entry.tag);
        page_owed[entry.tag] = 1'b1;
        if (entry.cid != 16'(tag_cid[entry.tag])) begin
          error($sformatf("data request for tag %0d carries cid %0h", entry.tag, entry.cid));
        end
      end else begin
        if (entry.cid != 16'(tag_cid[entry.tag])) begin
          error($sformatf("completion of tag %0d carries cid %0h", entry.tag, entry.cid));
        end
        if (page_owed[entry.tag]) begin
          error($sformatf("completion of tag %0d before the last beat of its page", entry.tag));
        end
        done[entry.tag] = entry;
      end
    end
  end

  // host: write data in request order
  int wdata_beat;

  initial begin
    s_wdata_tvalid = 1'b0;
    s_wdata_tdata = '0;
    s_wdata_tlast = 1'b0;
    wdata_beat = 0;
  end

  always @(posedge clk) begin
    if (s_wdata_tvalid && s_wdata_tready) begin
      if (wdata_beat == PAGE_BEATS - 1) begin
        wdata_beat = 0;
        page_owed[requests[0]] = 1'b0;
        void'(requests.pop_front());
      end else begin
        wdata_beat++;
      end
    end
    if (s_wdata_tvalid && !s_wdata_tready) begin
      // hold the offer
    end else if (requests.size() != 0 && !wdata_hold && $urandom_range(3) != 0) begin
      s_wdata_tvalid <= 1'b1;
      s_wdata_tdata <= page_word(tag_cid[requests[0]], wdata_beat);
      s_wdata_tlast <= (wdata_beat == PAGE_BEATS - 1);
    end else begin
      s_wdata_tvalid <= 1'b0;
    end
  end

  // host: read data
  int rdata_beats[NUM_TAGS];
  int rdata_expect_slot[NUM_TAGS];
  bit rdata_meta[NUM_TAGS];
  int rdata_source[NUM_TAGS];

  initial m_rdata_tready = 1'b0;

  always @(posedge clk) begin
    int tag;
    int slot;
    m_rdata_tready <= full_ready || ($urandom_range(3) != 0);
    if (m_rdata_tvalid && m_rdata_tready) begin
      tag = int'(m_rdata_tuser[TAG_W-1:0]);
      slot = int'(m_rdata_tuser[TUSER_W-1 -: SLOT_W]);
      if (done.exists(tag)) begin
        error($sformatf("read data for tag %0d after its completion", tag));
      end
      if (m_rdata_tuser[TAG_W]) begin
        rdata_meta[tag] = 1'b1;
        if (m_rdata_tdata !== page_word(rdata_source[tag], 512)) begin
          error($sformatf("metadata of tag %0d differs", tag));
        end
        if (!m_rdata_tlast || rdata_expect_slot[tag] != SLOTS_PER_PAGE) begin
          error($sformatf("metadata packet of tag %0d out of place", tag));
        end
      end else begin
        if (slot != rdata_expect_slot[tag]) begin
          error($sformatf("tag %0d slot %0d, expected slot %0d", tag, slot, rdata_expect_slot[tag]));
        end
        if (m_rdata_tdata !== page_word(rdata_source[tag], 32 * slot + rdata_beats[tag])) begin
          error($sformatf("tag %0d slot %0d beat %0d differs", tag, slot, rdata_beats[tag]));
        end
        if (m_rdata_tlast != (rdata_beats[tag] == 31)) begin
          error($sformatf("tag %0d slot %0d tlast on beat %0d", tag, slot, rdata_beats[tag]));
        end
        if (m_rdata_tlast) begin
          rdata_beats[tag] = 0;
          rdata_expect_slot[tag]++;
        end else begin
          rdata_beats[tag]++;
        end
      end
    end
  end

  // page buffer given to each tag, to see which later commands reuse one
  int tag_buffer[NUM_TAGS];

  always @(posedge clk) begin
    if (u_dut.u_core.sched_dmover_assign_valid && u_dut.u_core.dmover_sched_assign_ready) begin
      tag_buffer[u_dut.u_core.sched_dmover_assign.tag] = 2 * int'(u_dut.u_core.sched_dmover_assign.ch)
          + int'(u_dut.u_core.sched_dmover_assign.buf_id);
    end
  end

  // host: commands, tags tracked from the pool order
  int next_tag;

  task automatic send(pnf_opcode_e opcode, int ch, int ce, int lun, int block, int page, int cid,
                      output int tag);
    pnf_desc_t desc;
    desc = '0;
    desc.opcode = opcode;
    desc.t_level = 4'd9;
    desc.cid = 16'(cid);
    desc.ch = 3'(ch);
    desc.ce = 3'(ce);
    desc.lun = 1'(lun);
    desc.block = 16'(block);
    desc.page = 16'(page);
    desc.data_ptr = 64'hDEAD_BEEF_0000_0013;
    tag = next_tag;
    next_tag++;
    tag_cid[tag] = cid;
    @(negedge clk);
    s_cmd_tvalid = 1'b1;
    s_cmd_tdata = desc;
    do @(posedge clk); while (!s_cmd_tready);
    @(negedge clk);
    s_cmd_tvalid = 1'b0;
  endtask

  task automatic wait_done(int tag, string what);
    int clocks;
    clocks = 0;
    while (!done.exists(tag) && clocks < TIMEOUT) begin
      @(posedge clk);
      clocks++;
    end
    if (!done.exists(tag)) begin
      error($sformatf("%s (tag %0d) did not complete", what, tag));
    end else if (done[tag].status != ST_SUCCESS) begin
      error($sformatf("%s (tag %0d) completed with status %0d", what, tag, done[tag].status));
    end
  endtask

  task automatic wait_status(int tag, pnf_status_e status, string what);
    int clocks;
    clocks = 0;
    while (!done.exists(tag) && clocks < TIMEOUT) begin
      @(posedge clk);
      clocks++;
    end
    if (!done.exists(tag)) begin
      error($sformatf("%s (tag %0d) did not complete", what, tag));
    end else if (done[tag].status != status) begin
      error($sformatf("%s (tag %0d) completed with status %0d, expected %0d", what, tag,
                      done[tag].status, status));
    end
  endtask

  task automatic finish_test(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  initial begin
    int program_tag[NUM_CH];
    int read_tag[NUM_CH];
    int erase_tag;
    int tag_a;
    int tag_b;
    int clocks;
    passed = 0;
    failed = 0;
    errors = 0;
    next_tag = 0;
    s_cmd_tvalid = 1'b0;
    s_cmd_tdata = '0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // one program and one read back on every channel
    for (int ch = 0; ch < NUM_CH; ch++) begin
      send(OPC_PROGRAM, ch, ch, ch % 2, 10 + ch, 3, 16'h200 + ch, program_tag[ch]);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      wait_done(program_tag[ch], $sformatf("program on channel %0d", ch));
    end
    finish_test("program_all_channels");

    for (int ch = 0; ch < NUM_CH; ch++) begin
      send(OPC_READ, ch, ch, ch % 2, 10 + ch, 3, 16'h300 + ch, read_tag[ch]);
      rdata_source[read_tag[ch]] = 16'h200 + ch;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      wait_done(read_tag[ch], $sformatf("read on channel %0d", ch));
      if (rdata_expect_slot[read_tag[ch]] != SLOTS_PER_PAGE || !rdata_meta[read_tag[ch]]) begin
        error($sformatf("read on channel %0d sent %0d slots before its completion", ch,
                        rdata_expect_slot[read_tag[ch]]));
      end
      // a BCH read gives its level and no iteration count
      if (done.exists(read_tag[ch]) && done[read_tag[ch]].info != 32'h0000_0009) begin
        error($sformatf("read on channel %0d info %08h, expected 00000009", ch,
                        done[read_tag[ch]].info));
      end
    end
    finish_test("read_all_channels");

    // LUN 0 of CE 0 erasing, then program A to it and program B to LUN 1
    request_log.delete();
    send(OPC_ERASE, 0, 0, 0, 30, 0, 16'h400, erase_tag);
    repeat (2000) @(posedge clk);
    send(OPC_PROGRAM, 0, 0, 0, 32, 5, 16'h401, tag_a);
    send(OPC_PROGRAM, 0, 0, 1, 31, 5, 16'h402, tag_b);
    wait_done(erase_tag, "erase");
    wait_done(tag_a, "program A");
    wait_done(tag_b, "program B");
    if (request_log.size() != 2 || request_log[0] != tag_b || request_log[1] != tag_a) begin
      error($sformatf("data requests %p, expected B (%0d) before A (%0d)", request_log, tag_b, tag_a));
    end
    finish_test("review_erase_then_programs");

    // a program on channel 1 and one on channel 2 have asked for their pages while the
    // host holds them back; channel 1 is aborted and channel 2 taken offline
    begin
      localparam int unsigned CH_BASE = 32'h1000;
      localparam int unsigned CH_STRIDE = 32'h20;
      int abort_tag;
      int offline_tag;
      int old_buffer[2];
      int later_program[2][2];
      int later_read[2][2];
      bit reused;
      wdata_hold = 1'b1;
      send(OPC_PROGRAM, 1, 0, 0, 50, 1, 16'h500, abort_tag);
      send(OPC_PROGRAM, 2, 0, 0, 50, 1, 16'h501, offline_tag);
      clocks = 0;
      while (!(page_owed[abort_tag] && page_owed[offline_tag]) && clocks < TIMEOUT) begin
        @(posedge clk);
        clocks++;
      end
      if (!(page_owed[abort_tag] && page_owed[offline_tag])) begin
        error("the two programs did not ask for their data");
      end
      old_buffer[0] = tag_buffer[abort_tag];
      old_buffer[1] = tag_buffer[offline_tag];
      reg_write(CH_BASE + CH_STRIDE * 1 + 4, 32'h0000_0001);
      reg_write(CH_BASE + CH_STRIDE * 2, 32'h0000_0F01);
      repeat (3000) @(posedge clk);
      if (done.exists(abort_tag) || done.exists(offline_tag)) begin
        error("a program completed while its page was still owed");
      end

      // the host delivers both pages, slowly
      wdata_hold = 1'b0;
      wait_status(abort_tag, ST_ABORTED, "program on the aborted channel");
      wait_status(offline_tag, ST_ABORTED, "program on the offline channel");
      reg_write(CH_BASE + CH_STRIDE * 2, 32'h0000_0F00);

      // two programs and then two reads at once on each channel use both buffers
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < 2; p++) begin
          send(OPC_PROGRAM, 1 + k, 1 + p, 0, 51, 2, 16'h510 + 4 * k + p, later_program[k][p]);
        end
      end
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < 2; p++) begin
          wait_done(later_program[k][p], $sformatf("program after the abort on channel %0d", 1 + k));
        end
      end
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < 2; p++) begin
          send(OPC_READ, 1 + k, 1 + p, 0, 51, 2, 16'h520 + 4 * k + p, later_read[k][p]);
          rdata_source[later_read[k][p]] = 16'h510 + 4 * k + p;
        end
      end
      for (int k = 0; k < 2; k++) begin
        reused = 1'b0;
        for (int p = 0; p < 2; p++) begin
          wait_done(later_read[k][p], $sformatf("read after the abort on channel %0d", 1 + k));
          if (rdata_expect_slot[later_read[k][p]] != SLOTS_PER_PAGE || !rdata_meta[later_read[k][p]]) begin
            error($sformatf("read after the abort on channel %0d sent %0d slots", 1 + k,
                            rdata_expect_slot[later_read[k][p]]));
          end
          reused |= (tag_buffer[later_program[k][p]] == old_buffer[k]) ||
                    (tag_buffer[later_read[k][p]] == old_buffer[k]);
        end
        if (!reused) begin
          error($sformatf("no later command on channel %0d used buffer %0d", 1 + k, old_buffer[k]));
        end
      end
    end
    finish_test("owed_data_after_abort");

    // sustained reads, four LUNs per channel on separate CEs, two in flight
    // per LUN, bus busy measured between the 4th and the 20th completion
    begin
      localparam int unsigned READS = 6;
      localparam int unsigned FIRST = 4;
      localparam int unsigned LAST = 20;
      int lun_tag[NUM_CH][NUM_CE];
      int issued[NUM_CH][NUM_CE];
      int reads[NUM_CH][NUM_CE][$];
      int completed[NUM_CH];
      longint unsigned window_cycle[NUM_CH][2];
      longint unsigned window_beats[NUM_CH][2];
      real busy;
      real worst;
      int total;
      int tag;
      bit measured;
      full_ready = 1'b1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int ce = 0; ce < NUM_CE; ce++) begin
          send(OPC_PROGRAM, ch, ce, 0, 40, 0, 16'h1000 + 16 * ch + ce, lun_tag[ch][ce]);
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int ce = 0; ce < NUM_CE; ce++) begin
          wait_done(lun_tag[ch][ce], "program for the sustained reads");
          issued[ch][ce] = 0;
        end
        completed[ch] = 0;
      end
      total = 0;
      clocks = 0;
      measured = 1'b0;
      while (!(total == NUM_CH * NUM_CE * READS && measured) && clocks < 4 * TIMEOUT) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          for (int ce = 0; ce < NUM_CE; ce++) begin
            if (issued[ch][ce] < READS
                && (issued[ch][ce] < 2 || done.exists(reads[ch][ce][issued[ch][ce] - 2]))) begin
              send(OPC_READ, ch, ce, 0, 40, 0, 16'h2000 + total, tag);
              rdata_source[tag] = 16'h1000 + 16 * ch + ce;
              reads[ch][ce].push_back(tag);
              issued[ch][ce]++;
              total++;
            end
          end
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          int count;
          count = 0;
          for (int ce = 0; ce < NUM_CE; ce++) begin
            foreach (reads[ch][ce][i]) begin
              if (done.exists(reads[ch][ce][i])) begin
                count++;
              end
            end
          end
          if (count >= FIRST && completed[ch] < FIRST) begin
            window_cycle[ch][0] = cycle;
            window_beats[ch][0] = data_beats[ch];
          end
          if (count >= LAST && completed[ch] < LAST) begin
            window_cycle[ch][1] = cycle;
            window_beats[ch][1] = data_beats[ch];
          end
          completed[ch] = count;
        end
        measured = 1'b1;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          measured &= (completed[ch] >= LAST);
        end
        @(posedge clk);
        clocks++;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int ce = 0; ce < NUM_CE; ce++) begin
          foreach (reads[ch][ce][i]) begin
            wait_done(reads[ch][ce][i], "sustained read");
          end
        end
      end
      worst = 1.0;
      if (!measured) begin
        error("the measurement window never closed");
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        busy = real'(window_beats[ch][1] - window_beats[ch][0])
               / real'(window_cycle[ch][1] - window_cycle[ch][0]);
        if (busy < worst) begin
          worst = busy;
        end
        $display("THROUGHPUT channel %0d data bus busy %5.1f%% over %0d clocks", ch, 100.0 * busy,
                 window_cycle[ch][1] - window_cycle[ch][0]);
      end
      $display("THROUGHPUT lowest channel %5.1f%% (target 90%%)", 100.0 * worst);
      if (worst < 0.9) begin
        error("data bus busy below 90% on a channel");
      end
    end
    finish_test("sustained_reads");

    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (phy_errors[ch] != 0) begin
        error($sformatf("PHY model of channel %0d reports %0d errors", ch, phy_errors[ch]));
      end
    end
    finish_test("phy_models_clean");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

module tb_pnf_chan_perf;
  import pnf_pkg::*;
  import pnf_seq_default_pkg::*;
  import pnf_nand_model_pkg::*;

  localparam int unsigned NUM_CE = 8;
  localparam longint unsigned WATCHDOG = 2_000_000;
  localparam int unsigned SUSPEND_LIMIT = 600;
  localparam int unsigned RELEASE_TAIL = 600;
  localparam int unsigned BUSY_TARGET_PCT = 90;
  localparam logic [7:0] SUSPEND_CMD = 8'h61;
  localparam logic [7:0] RESUME_CMD = 8'hD2;

  `include "tb_pnf_chan_harness.svh"

  logic [31:0] mi_table [2][SEQ_DEPTH];

  int unsigned     passes;
  int unsigned     fails;
  longint unsigned cycle;

  pnf_seq_evt_t evt_of_tag [int unsigned];
  int unsigned  landed_of_tag [int unsigned];
  logic [7:0]   next_tag;
  semaphore     op_lock;

  // data beats seen on the pins
  longint unsigned beats;
  bit              count_beats;

  // buffer release stand-in: a buffer comes free a fixed tail after its last slot lands
  bit              buf_free [2];
  longint unsigned buf_free_at [2];
  int unsigned     buf_tag [2];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (count_beats && phy_phase_start && (phy_phase == 2'd0)
        && ((phy_cyc_type == CYC_DOUT) || (phy_cyc_type == CYC_DIN))) begin
      beats <= beats + 1;
    end
  end

  function automatic void pass(input string what);
    passes++;
    $display("PASS %s", what);
  endfunction

  function automatic void fail(input string what);
    fails++;
    $display("FAIL %s (cycle %0d)", what, cycle);
  endfunction

  always @(posedge clk) begin
    if (seq_cfg_mi_req) begin
      cfg_seq_mi_data <= mi_table[seq_cfg_mi_bank][seq_cfg_mi_pc];
    end
    cfg_seq_retry_data <= '0;
  end

  always @(posedge clk) begin
    if (seq_sched_evt_valid && sched_seq_evt_ready) begin
      evt_of_tag[seq_sched_evt.tag] = seq_sched_evt;
    end
    if (seq_dmover_evt_valid && dmover_seq_evt_ready && (seq_dmover_evt.kind == DM_SLOT_LANDED)) begin
      if (!landed_of_tag.exists(seq_dmover_evt.tag)) begin
        landed_of_tag[seq_dmover_evt.tag] = 0;
      end
      landed_of_tag[seq_dmover_evt.tag]++;
      if ((landed_of_tag[seq_dmover_evt.tag] == SLOTS_PER_PAGE)
          && (buf_tag[seq_dmover_evt.buf_id] == seq_dmover_evt.tag)) begin
        buf_free_at[seq_dmover_evt.buf_id] = cycle + RELEASE_TAIL;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (!buf_free[b] && (cycle >= buf_free_at[b])) begin
        buf_free[b] = 1'b1;
      end
    end
  end

  function automatic int unsigned row_of(input int unsigned lun, input int unsigned block,
                                         input int unsigned page);
    return (lun << 20) | ((block & 12'hFFF) << 8) | (page & 8'hFF);
  endfunction

  // a two-clock data cycle and longer command cycles
  function automatic pnf_profile_t slow_profile();
    pnf_profile_t profile;
    profile = default_profile();
    profile.cyc[CYC_CMD][0] = phase(6'b110011, 8'd5);
    profile.cyc[CYC_CMD][1] = phase(6'b111011, 8'd4);
    profile.cyc[CYC_CMD][2] = phase(6'b011001, 8'd1);
    profile.cyc[CYC_ADDR][0] = phase(6'b110101, 8'd5);
    profile.cyc[CYC_ADDR][1] = phase(6'b111101, 8'd4);
    profile.cyc[CYC_DIN][0] = phase(6'b111001, 8'd2);
    profile.cyc[CYC_DOUT][0] = phase(6'b001001, 8'd1);
    profile.cyc[CYC_DOUT][1] = phase(6'b011001, 8'd1);
    profile.cyc[CYC_STAT][0] = phase(6'b001001, 8'd6);
    profile.cyc[CYC_STAT][1] = phase(6'b011001, 8'd2);
    profile.t_whr = 16'd30;
    profile.t_adl = 16'd30;
    profile.poll_interval = 16'd200;
    return profile;
  endfunction

  task automatic issue(input pnf_seq_op_t op);
    op_lock.get(1);
    @(negedge clk);
    sched_seq_valid = 1'b1;
    sched_seq_op = op;
    @(posedge clk);
    while (!seq_sched_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    sched_seq_valid = 1'b0;
    op_lock.put(1);
  endtask

  function automatic pnf_seq_op_t make_op(input int unsigned tag, input pnf_entry_e entry,
                                          input int unsigned ce, input int unsigned lun,
                                          input int unsigned block, input int unsigned page,
                                          input int unsigned epoch, input bit buf_id);
    pnf_seq_op_t op;
    op = '0;
    op.tag = TAG_W'(tag);
    op.entry = entry;
    op.lun = CLUN_W'({ce[CE_W-1:0], lun[0]});
    op.block = BLOCK_W'(block);
    op.page = PAGE_W'(page);
    op.epoch = EPOCH_W'(epoch);
    op.buf_id = buf_id;
    op.slot_mask = '1;
    return op;
  endfunction

  function automatic int unsigned new_tag();
    int unsigned tag;
    tag = next_tag;
    next_tag++;
    evt_of_tag.delete(tag);
    landed_of_tag.delete(tag);
    return tag;
  endfunction

  task automatic wait_evt(input int unsigned tag, input longint unsigned limit, output pnf_seq_evt_t evt);
    longint unsigned start;
    start = cycle;
    while (!evt_of_tag.exists(tag) && (cycle < start + limit)) begin
      @(posedge clk);
    end
    if (evt_of_tag.exists(tag)) begin
      evt = evt_of_tag[tag];
    end else begin
      evt = '0;
      evt.kind = EVT_TIMEOUT;
      evt.status = ST_INVALID;
    end
  endtask

  task automatic run_op(input pnf_seq_op_t op, output pnf_seq_evt_t evt);
    issue(op);
    wait_evt(op.tag, 1_000_000, evt);
  endtask

  function automatic page_t random_page();
    page_t data;
    data = new[PAGE_BEATS];
    foreach (data[i]) begin
      data[i] = $urandom();
    end
    return data;
  endfunction

  // reads that keep one lun of a ce streaming data-out until told to stop
  bit stream_stop;

  task automatic streamer(input int unsigned ce, input int unsigned epoch, input bit buf_id);
    pnf_seq_evt_t evt;
    int unsigned  page;
    page = 0;
    while (!stream_stop) begin
      run_op(make_op(new_tag(), EP_READ, ce, 0, 20, page, epoch, buf_id), evt);
      if (evt.kind != EVT_DOUT_DONE) begin
        fail($sformatf("streaming read on ce %0d ended %s", ce, evt.kind.name()));
        return;
      end
      page++;
    end
  endtask

  // the ce mate stays busy with programs while the erase is suspended
  task automatic mate_programs(input int unsigned epoch);
    pnf_seq_evt_t evt;
    int unsigned  page;
    page = 0;
    while (!stream_stop) begin
      run_op(make_op(new_tag(), EP_PROGRAM, 0, 1, 30, page, epoch, 1'b1), evt);
      if (evt.kind != EVT_DONE) begin
        fail($sformatf("ce mate program ended %s", evt.kind.name()));
        return;
      end
      page++;
    end
  endtask

  // suspend an erase for a read, with the ce mate busy and other ces streaming
  task automatic suspend_case(input int unsigned epoch, input int unsigned rounds, input string name,
                              output longint unsigned worst);
    pnf_seq_evt_t    evt;
    int unsigned     erase_tag;
    int unsigned     read_tag;
    int unsigned     read_row;
    longint unsigned latency;
    page_t           want;
    page_t           got;
    bit              ok;
    int unsigned     mate_busy_rounds;

    worst = 0;
    ok = 1'b1;
    mate_busy_rounds = 0;
    stream_stop = 1'b0;
    fork
      streamer(1, epoch, 1'b0);
      streamer(2, epoch, 1'b0);
      mate_programs(epoch);
    join_none

    for (int r = 0; r < rounds; r++) begin
      erase_tag = new_tag();
      issue(make_op(erase_tag, EP_ERASE, 0, 0, 100 + r, 0, epoch, 1'b0));
      repeat (3000 + $urandom_range(0, 4000)) @(posedge clk);
      if (u_phy.target[0].lun[1].busy(u_phy.now)) begin
        mate_busy_rounds++;
      end

      read_row = row_of(0, 300, r);
      want = random_page();
      u_phy.target[0].write_page(0, read_row, want);
      read_tag = new_tag();
      issue(make_op(erase_tag, EP_SUSPEND, 0, 0, 100 + r, 0, epoch, 1'b0));
      issue(make_op(read_tag, EP_READ, 0, 0, 300, r, epoch, 1'b1));

      wait_evt(erase_tag, 200_000, evt);
      if (evt.kind != EVT_SUSPENDED || evt.entry != EP_SUSPEND) begin
        fail($sformatf("%s round %0d: suspend ended %s", name, r, evt.kind.name()));
        ok = 1'b0;
      end
      evt_of_tag.delete(erase_tag);
      wait_evt(read_tag, 200_000, evt);
      if (evt.kind != EVT_DOUT_DONE || landed_of_tag[read_tag] != SLOTS_PER_PAGE) begin
        fail($sformatf("%s round %0d: read ended %s", name, r, evt.kind.name()));
        ok = 1'b0;
      end

      latency = u_phy.target[0].lun[0].read_started_at - u_phy.target[0].lun[0].suspend_ready_at;
      if (u_phy.target[0].lun[0].read_started_at < u_phy.target[0].lun[0].suspend_ready_at) begin
        fail($sformatf("%s round %0d: read command before the suspend ended", name, r));
        ok = 1'b0;
      end else if (latency > worst) begin
        worst = latency;
      end

      // the buffer of the read is checked through the host-side port
      read_buffer(1'b1, got);
      for (int i = 0; i < PAGE_BEATS; i++) begin
        if (got[i] !== want[i]) begin
          fail($sformatf("%s round %0d: read beat %0d is %h, expected %h", name, r, i, got[i], want[i]));
          ok = 1'b0;
          break;
        end
      end

      run_op(make_op(erase_tag, EP_RESUME, 0, 0, 100 + r, 0, epoch, 1'b0), evt);
      if (evt.kind != EVT_RESUMED) begin
        fail($sformatf("%s round %0d: resume ended %s", name, r, evt.kind.name()));
        ok = 1'b0;
      end
      evt_of_tag.delete(erase_tag);
      wait_evt(erase_tag, 400_000, evt);
      if (evt.kind != EVT_DONE || evt.status != ST_SUCCESS) begin
        fail($sformatf("%s round %0d: erase ended %s %s", name, r, evt.kind.name(), evt.status.name()));
        ok = 1'b0;
      end
    end

    stream_stop = 1'b1;
    wait fork;
    if (ok) begin
      pass($sformatf("%s: %0d suspended erases, each read ran during the suspension", name, rounds));
    end
    if (mate_busy_rounds * 2 >= rounds) begin
      pass($sformatf("%s: ce mate busy at %0d of %0d suspends", name, mate_busy_rounds, rounds));
    end else begin
      fail($sformatf("%s: ce mate busy at only %0d of %0d suspends", name, mate_busy_rounds, rounds));
    end
    $display("%s: worst clocks from suspend busy end to the read's 00h: %0d", name, worst);
    if (worst <= SUSPEND_LIMIT) begin
      pass($sformatf("%s: suspend to read within %0d clocks (worst %0d)", name, SUSPEND_LIMIT, worst));
    end else begin
      fail($sformatf("%s: suspend to read took %0d clocks", name, worst));
    end
  endtask

  task automatic read_buffer(input bit buf_id, output page_t data);
    int unsigned issued;
    int unsigned got;
    data = new[PAGE_BEATS];
    issued = 0;
    got = 0;
    while (got < BUF_WORDS) begin
      @(negedge clk);
      dmover_pbuf_valid = issued < BUF_WORDS;
      dmover_pbuf_req.we = 1'b0;
      dmover_pbuf_req.buf_id = buf_id;
      dmover_pbuf_req.addr = BUF_ADDR_W'(issued);
      @(posedge clk);
      if (pbuf_dmover_rvalid) begin
        for (int b = 0; b < BEATS_PER_WORD; b++) begin
          data[got*BEATS_PER_WORD+b] = pbuf_dmover_rdata[b*DQ_W+:DQ_W];
        end
        got++;
      end
      if (dmover_pbuf_valid && pbuf_dmover_ready) begin
        issued++;
      end
    end
    @(negedge clk);
    dmover_pbuf_valid = 1'b0;
  endtask

  // sustained reads on four luns of separate ces through two buffers
  task automatic throughput_case(input int unsigned pages, input int unsigned warmup);
    int unsigned     lun_tag [4];
    bit              lun_busy [4];
    int unsigned     issued;
    int unsigned     done;
    int unsigned     next_lun;
    longint unsigned start;
    longint unsigned window;
    int unsigned     pct_x10;
    bit              ok;

    ok = 1'b1;
    issued = 0;
    done = 0;
    next_lun = 0;
    for (int l = 0; l < 4; l++) begin
      lun_busy[l] = 1'b0;
    end
    for (int b = 0; b < 2; b++) begin
      buf_free[b] = 1'b1;
      buf_free_at[b] = '1;
    end
    beats = 0;
    count_beats = 1'b0;
    start = cycle;

    while (done < pages) begin
      @(posedge clk);
      for (int l = 0; l < 4; l++) begin
        if (lun_busy[l] && evt_of_tag.exists(lun_tag[l])) begin
          if (evt_of_tag[lun_tag[l]].kind != EVT_DOUT_DONE) begin
            fail($sformatf("throughput read on ce %0d ended %s", 4 + l, evt_of_tag[lun_tag[l]].kind.name()));
            ok = 1'b0;
          end
          lun_busy[l] = 1'b0;
          done++;
          if (done == warmup) begin
            count_beats = 1'b1;
            beats = 0;
            start = cycle;
          end
        end
      end

      // the next read goes out as soon as a buffer is free
      for (int b = 0; b < 2; b++) begin
        if (buf_free[b] && (issued < pages) && !lun_busy[next_lun]) begin
          int unsigned tag;
          tag = new_tag();
          buf_free[b] = 1'b0;
          buf_free_at[b] = '1;
          buf_tag[b] = tag;
          lun_tag[next_lun] = tag;
          lun_busy[next_lun] = 1'b1;
          issue(make_op(tag, EP_READ, 4 + next_lun, 0, 50, issued, 0, 1'(b)));
          issued++;
          next_lun = (next_lun + 1) % 4;
        end
      end
    end
    count_beats = 1'b0;
    window = cycle - start;
    pct_x10 = int'((beats * 1000) / window);
    $display("throughput: %0d data beats in %0d clocks, bus busy %0d.%0d%% over %0d pages", beats, window,
        pct_x10 / 10, pct_x10 % 10, pages - warmup);
    if (ok) begin
      pass($sformatf("throughput: %0d reads finished", pages));
    end
    if (pct_x10 >= BUSY_TARGET_PCT * 10) begin
      pass($sformatf("throughput: data bus busy %0d.%0d%%, at least %0d%%", pct_x10 / 10, pct_x10 % 10,
          BUSY_TARGET_PCT));
    end else begin
      fail($sformatf("throughput: data bus busy %0d.%0d%%, below %0d%%", pct_x10 / 10, pct_x10 % 10,
          BUSY_TARGET_PCT));
    end
  endtask

  // back-to-back programs on four luns of separate ces, one page or a plane pair per op
  task automatic program_case(input bit paired, input int unsigned rounds, output int unsigned mbps);
    longint unsigned start;
    longint unsigned window;
    int unsigned     pages;
    bit              ok;
    string           name;

    name = paired ? "program pairs" : "single-plane programs";
    ok = 1'b1;
    start = cycle;
    for (int l = 0; l < 4; l++) begin
      fork
        automatic int unsigned lun = l;
        begin
          for (int r = 0; r < rounds; r++) begin
            pnf_seq_op_t  op;
            pnf_seq_evt_t evt;
            int unsigned  tag;
            int unsigned  pair_tag;
            tag = new_tag();
            op = make_op(tag, EP_PROGRAM, lun, 1, 200, r, 0, 1'b0);
            if (paired) begin
              pair_tag = new_tag();
              op.pair_valid = 1'b1;
              op.pair_tag = TAG_W'(pair_tag);
              op.pair_block = BLOCK_W'(201);
              op.pair_buf_id = 1'b1;
            end
            issue(op);
            wait_evt(tag, 200_000, evt);
            if (evt.kind != EVT_DONE || evt.status != ST_SUCCESS) begin
              fail($sformatf("%s on ce %0d ended %s %s", name, lun, evt.kind.name(), evt.status.name()));
              ok = 1'b0;
            end
            if (paired) begin
              wait_evt(pair_tag, 1_000, evt);
              if (evt.kind != EVT_DONE || evt.status != ST_SUCCESS) begin
                fail($sformatf("%s on ce %0d, second half ended %s %s", name, lun, evt.kind.name(),
                    evt.status.name()));
                ok = 1'b0;
              end
            end
          end
        end
      join_none
    end
    wait fork;

    window = cycle - start;
    pages = 4 * rounds * (paired ? 2 : 1);
    mbps = int'((longint'(pages) * PAGE_DATA_BYTES * 320) / window);
    $display("%s: %0d pages in %0d clocks, %0d MB/s of host data at 320 MHz", name, pages, window, mbps);
    if (ok) begin
      pass($sformatf("%s: %0d pages programmed", name, pages));
    end
  endtask

  initial begin
    longint unsigned worst_fast;
    longint unsigned worst_slow;
    int unsigned     program_single;
    int unsigned     program_paired;

    rst_n = 1'b0;
    cycle = 0;
    passes = 0;
    fails = 0;
    next_tag = 8'd1;
    op_lock = new(1);
    cfg_init_done = 1'b0;
    cfg_wp = 1'b0;
    cfg_ce_enable = '1;
    sched_seq_valid = 1'b0;
    sched_seq_op = '0;
    sched_seq_evt_ready = 1'b1;
    dmover_seq_evt_ready = 1'b1;
    dmover_pbuf_valid = 1'b0;
    dmover_pbuf_req = '0;
    count_beats = 1'b0;
    beats = 0;
    void'($urandom(32'h5eed_0011));

    cfg_profile[0] = default_profile();
    cfg_profile[1] = slow_profile();
    cfg_entries[0] = default_entries();
    cfg_entries[1] = default_entries();
    for (int b = 0; b < 2; b++) begin
      for (int pc = 0; pc < SEQ_DEPTH; pc++) begin
        mi_table[b][pc] = default_mi(SEQ_PC_W'(pc));
      end
      mi_table[b][52] = mi_cmd(SUSPEND_CMD);
      mi_table[b][53] = mi_addr(ADDR_ROW, 8'h00);
      mi_table[b][54] = mi_wait(TO_SUSPEND);
      mi_table[b][55] = mi_poll(1'b1, 1'b0, 1'b1);
      mi_table[b][56] = mi_end();
      mi_table[b][57] = mi_cmd(RESUME_CMD);
      mi_table[b][58] = mi_addr(ADDR_ROW, 8'h00);
      mi_table[b][59] = mi_end();
      cfg_entries[b][EP_SUSPEND] = '{valid: 1'b1, target_scope: 1'b0, pc: 6'd52};
      cfg_entries[b][EP_RESUME] = '{valid: 1'b1, target_scope: 1'b0, pc: 6'd57};
    end

    u_phy.times.t_r = 4000;
    u_phy.times.t_prog = 30_000;
    u_phy.times.t_bers = 40_000;
    u_phy.times.t_susp = 1000;
    for (int e = 0; e < 256; e++) begin
      u_phy.set_profile(e, cfg_profile[e % 2]);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    cfg_init_done <= 1'b1;
    while (!seq_init_done && cycle < 200_000) begin
      @(posedge clk);
    end
    if (!seq_init_done) begin
      fail("seq_init_done never rose");
    end

    suspend_case(0, 8, "suspend, reset profile", worst_fast);
    suspend_case(1, 8, "suspend, two-clock data cycle", worst_slow);
    throughput_case(24, 4);
    program_case(1'b0, 4, program_single);
    program_case(1'b1, 4, program_paired);
    if (program_paired > program_single) begin
      pass($sformatf("pairing raises program throughput from %0d to %0d MB/s", program_single, program_paired));
    end else begin
      fail($sformatf("pairing does not raise program throughput (%0d, %0d MB/s)", program_single,
          program_paired));
    end

    repeat (100) @(posedge clk);
    if (u_phy.total_errors() == 0) begin
      pass("nand and phy model checks");
    end else begin
      fail($sformatf("%0d nand or phy model errors", u_phy.total_errors()));
    end
    $display("%0d passed, %0d failed", passes, fails);
    $finish;
  end

  initial begin
    while (cycle < WATCHDOG) begin
      @(posedge clk);
    end
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passes, fails + 1);
    $finish;
  end

endmodule

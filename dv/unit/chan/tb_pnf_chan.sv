module tb_pnf_chan;
  import pnf_pkg::*;
  import pnf_seq_default_pkg::*;
  import pnf_nand_model_pkg::*;

  localparam int unsigned NUM_CE = 8;
  localparam longint unsigned WATCHDOG = 3_000_000;
  localparam logic [7:0] SUSPEND_CMD = 8'h61;
  localparam logic [7:0] RESUME_CMD = 8'hD2;

  `include "tb_pnf_chan_harness.svh"

  // sequence tables with suspend and resume loaded
  logic [31:0] mi_table [2][SEQ_DEPTH];

  int unsigned passes;
  int unsigned fails;
  longint unsigned cycle;

  pnf_seq_evt_t evt_of_tag [int unsigned];
  int unsigned  landed_of_tag [int unsigned];
  int unsigned  aborts_of_tag [int unsigned];
  logic [7:0]   next_tag;
  semaphore     op_lock;
  semaphore     buf_lock;
  page_t        expected_page [int unsigned];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void pass(input string what);
    passes++;
    $display("PASS %s", what);
  endfunction

  function automatic void fail(input string what);
    fails++;
    $display("FAIL %s (cycle %0d)", what, cycle);
  endfunction

  // configuration memory, data valid the clock after the request
  always @(posedge clk) begin
    if (seq_cfg_mi_req) begin
      cfg_seq_mi_data <= mi_table[seq_cfg_mi_bank][seq_cfg_mi_pc];
    end
    cfg_seq_retry_data <= '0;
  end

  // events
  always @(posedge clk) begin
    if (seq_sched_evt_valid && sched_seq_evt_ready) begin
      evt_of_tag[seq_sched_evt.tag] = seq_sched_evt;
    end
    if (seq_dmover_evt_valid && dmover_seq_evt_ready) begin
      if (seq_dmover_evt.kind == DM_SLOT_LANDED) begin
        if (!landed_of_tag.exists(seq_dmover_evt.tag)) begin
          landed_of_tag[seq_dmover_evt.tag] = 0;
        end
        landed_of_tag[seq_dmover_evt.tag]++;
      end else begin
        aborts_of_tag[seq_dmover_evt.tag] = 1;
      end
    end
  end

  function automatic int unsigned row_of(input int unsigned lun, input int unsigned block,
                                         input int unsigned page);
    return (lun << 20) | ((block & 12'hFFF) << 8) | (page & 8'hFF);
  endfunction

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
    return profile;
  endfunction

  function automatic pnf_profile_t test_profile(input bit slow);
    pnf_profile_t profile;
    profile = slow ? slow_profile() : default_profile();
    profile.timeout[TO_READ] = 24'd20_000;
    profile.timeout[TO_PROGRAM] = 24'd100_000;
    profile.timeout[TO_ERASE] = 24'd60_000;
    profile.timeout[TO_RESET] = 24'd10_000;
    profile.timeout[TO_FEATURE] = 24'd5_000;
    profile.timeout[TO_SUSPEND] = 24'd10_000;
    profile.timeout[TO_RESUME] = 24'd10_000;
    profile.timeout[TO_STATUS] = 24'd10_000;
    return profile;
  endfunction

  // scheduler side
  // tasks drive on the falling edge, so a task that resumes in the clock of a
  // rising edge never drives and samples in the same step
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

  task automatic run_op(input pnf_entry_e entry, input int unsigned ce, input int unsigned lun,
                        input int unsigned block, input int unsigned page, input int unsigned epoch,
                        input bit buf_id, input bit scramble, output pnf_seq_evt_t evt,
                        input longint unsigned limit = 400_000);
    pnf_seq_op_t     op;
    int unsigned     tag;
    longint unsigned start;
    tag = next_tag;
    next_tag++;
    evt_of_tag.delete(tag);
    landed_of_tag.delete(tag);
    aborts_of_tag.delete(tag);
    op = '0;
    op.tag = TAG_W'(tag);
    op.entry = entry;
    op.lun = CLUN_W'({ce[CE_W-1:0], lun[0]});
    op.block = BLOCK_W'(block);
    op.page = PAGE_W'(page);
    op.epoch = EPOCH_W'(epoch);
    op.buf_id = buf_id;
    op.scramble = scramble;
    op.slot_mask = '1;
    op.feat_addr = 8'h89;
    issue(op);
    start = cycle;
    while (!evt_of_tag.exists(tag) && cycle < start + limit) begin
      @(posedge clk);
    end
    if (!evt_of_tag.exists(tag)) begin
      fail($sformatf("%s on ce %0d lun %0d got no event in %0d clocks", entry.name(), ce, lun, limit));
      evt = '0;
      evt.kind = EVT_TIMEOUT;
      evt.status = ST_INVALID;
    end else begin
      evt = evt_of_tag[tag];
    end
  endtask

  // page buffer through the host-side port
  task automatic fill_buffer(input bit buf_id, input page_t data);
    buf_lock.get(1);
    for (int w = 0; w < BUF_WORDS; w++) begin
      @(negedge clk);
      dmover_pbuf_valid = 1'b1;
      dmover_pbuf_req.we = 1'b1;
      dmover_pbuf_req.buf_id = buf_id;
      dmover_pbuf_req.addr = BUF_ADDR_W'(w);
      for (int b = 0; b < BEATS_PER_WORD; b++) begin
        dmover_pbuf_req.wdata[b*DQ_W+:DQ_W] = data[w*BEATS_PER_WORD+b];
      end
      @(posedge clk);
      while (!pbuf_dmover_ready) begin
        @(posedge clk);
      end
    end
    @(negedge clk);
    dmover_pbuf_valid = 1'b0;
    buf_lock.put(1);
  endtask

  task automatic read_buffer(input bit buf_id, output page_t data);
    int unsigned issued;
    int unsigned got;
    data = new[PAGE_BEATS];
    buf_lock.get(1);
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
    buf_lock.put(1);
  endtask

  function automatic page_t random_page();
    page_t data;
    data = new[PAGE_BEATS];
    foreach (data[i]) begin
      data[i] = $urandom();
    end
    return data;
  endfunction

  function automatic int unsigned page_mismatches(input page_t got, input page_t want);
    int unsigned count;
    count = 0;
    foreach (want[i]) begin
      if (got[i] !== want[i]) begin
        if (count == 0) begin
          $display("first wrong beat %0d: %h, expected %h", i, got[i], want[i]);
        end
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit row_bytes_are(input int unsigned ce, input int unsigned first,
                                       input int unsigned row);
    return u_phy.target[ce].addr_bytes[first] == row[7:0]
        && u_phy.target[ce].addr_bytes[first+1] == row[15:8]
        && u_phy.target[ce].addr_bytes[first+2] == row[23:16];
  endfunction

  // program then read back one page, data compared
  task automatic program_page(input int unsigned ce, input int unsigned lun, input int unsigned block,
                              input int unsigned page, input int unsigned epoch, input bit buf_id,
                              input bit scramble, input string name);
    pnf_seq_evt_t evt;
    page_t        data;
    data = random_page();
    fill_buffer(buf_id, data);
    run_op(EP_PROGRAM, ce, lun, block, page, epoch, buf_id, scramble, evt);
    if (evt.kind != EVT_DONE || evt.status != ST_SUCCESS) begin
      fail($sformatf("%s: program ended %s %s", name, evt.kind.name(), evt.status.name()));
      return;
    end
    expected_page[(ce << 24) | row_of(lun, block, page)] = data;
    if (!scramble) begin
      page_t stored;
      stored = u_phy.target[ce].read_page(lun, row_of(lun, block, page));
      if (page_mismatches(stored, data) != 0) begin
        fail($sformatf("%s: array holds %0d wrong beats", name, page_mismatches(stored, data)));
        return;
      end
    end
    pass($sformatf("%s: program", name));
  endtask

  task automatic read_page_check(input int unsigned ce, input int unsigned lun, input int unsigned block,
                                 input int unsigned page, input int unsigned epoch, input bit buf_id,
                                 input bit scramble, input string name);
    pnf_seq_evt_t evt;
    page_t        data;
    page_t        want;
    int unsigned  key;
    key = (ce << 24) | row_of(lun, block, page);
    want = expected_page.exists(key) ? expected_page[key]
        : u_phy.target[ce].read_page(lun, row_of(lun, block, page));
    run_op(EP_READ, ce, lun, block, page, epoch, buf_id, scramble, evt);
    if (evt.kind != EVT_DOUT_DONE) begin
      fail($sformatf("%s: read ended %s %s", name, evt.kind.name(), evt.status.name()));
      return;
    end
    if (landed_of_tag[evt.tag] != SLOTS_PER_PAGE) begin
      fail($sformatf("%s: %0d slots landed", name, landed_of_tag[evt.tag]));
    end
    read_buffer(buf_id, data);
    if (page_mismatches(data, want) != 0) begin
      fail($sformatf("%s: %0d beats differ", name, page_mismatches(data, want)));
      return;
    end
    pass($sformatf("%s: read", name));
  endtask

  // directed basic sequences
  task automatic basic_sequences(input int unsigned ce, input int unsigned lun, input int unsigned epoch,
                                 input string name);
    pnf_seq_evt_t evt;
    page_t        data;
    int unsigned  row;
    row = row_of(lun, 37, 5);

    run_op(EP_READ_ID, ce, lun, 0, 0, epoch, 1'b0, 1'b0, evt);
    if (evt.kind == EVT_DONE && evt.result == 32'hB655_D7EC
        && u_phy.target[ce].addr_bytes[0] == 8'h00) begin
      pass($sformatf("%s: 90h read id", name));
    end else begin
      fail($sformatf("%s: read id ended %s result %h", name, evt.kind.name(), evt.result));
    end

    run_op(EP_READ_STATUS, ce, lun, 0, 0, epoch, 1'b0, 1'b0, evt);
    if (evt.kind == EVT_DONE && evt.result[7:0] == 8'hC0) begin
      pass($sformatf("%s: 78h status after reset is C0h", name));
    end else begin
      fail($sformatf("%s: status ended %s result %h", name, evt.kind.name(), evt.result));
    end

    program_page(ce, lun, 37, 5, epoch, 1'b0, 1'b0, $sformatf("%s: 80h/10h", name));
    if (row_bytes_are(ce, 0, row) && u_phy.target[ce].cmd == 8'h78) begin
      pass($sformatf("%s: program status polled with 78h and the row", name));
    end else begin
      fail($sformatf("%s: last command %02h, row bytes %02h %02h %02h", name, u_phy.target[ce].cmd,
          u_phy.target[ce].addr_bytes[0], u_phy.target[ce].addr_bytes[1], u_phy.target[ce].addr_bytes[2]));
    end

    read_page_check(ce, lun, 37, 5, epoch, 1'b1, 1'b0, $sformatf("%s: 00h/30h", name));
    if (row_bytes_are(ce, 2, row) && u_phy.target[ce].addr_bytes[0] == 8'h00
        && u_phy.target[ce].addr_bytes[1] == 8'h00) begin
      pass($sformatf("%s: five-cycle address of the read", name));
    end else begin
      fail($sformatf("%s: read address bytes %02h %02h %02h %02h %02h, row %06h", name,
          u_phy.target[ce].addr_bytes[0], u_phy.target[ce].addr_bytes[1],
          u_phy.target[ce].addr_bytes[2], u_phy.target[ce].addr_bytes[3],
          u_phy.target[ce].addr_bytes[4], row));
    end

    run_op(EP_ERASE, ce, lun, 37, 0, epoch, 1'b0, 1'b0, evt);
    if (evt.kind == EVT_DONE && evt.status == ST_SUCCESS && !u_phy.target[ce].page_written(lun, row)) begin
      pass($sformatf("%s: 60h/D0h erase", name));
    end else begin
      fail($sformatf("%s: erase ended %s %s", name, evt.kind.name(), evt.status.name()));
    end
    expected_page.delete((ce << 24) | row);
    read_page_check(ce, lun, 37, 5, epoch, 1'b0, 1'b0, $sformatf("%s: erased page reads FFh", name));

    run_op(EP_RESET, ce, lun, 0, 0, epoch, 1'b0, 1'b0, evt);
    if (evt.kind == EVT_DONE && u_phy.target[ce].cmd == 8'hFF) begin
      pass($sformatf("%s: FFh reset", name));
    end else begin
      fail($sformatf("%s: reset ended %s %s", name, evt.kind.name(), evt.status.name()));
    end

    // program and erase fail status
    u_phy.target[ce].fail_program(lun, row_of(lun, 40, 1));
    data = random_page();
    fill_buffer(1'b0, data);
    run_op(EP_PROGRAM, ce, lun, 40, 1, epoch, 1'b0, 1'b0, evt);
    if (evt.kind == EVT_DONE && evt.status == ST_PROGRAM_FAIL) begin
      pass($sformatf("%s: program fail reported", name));
    end else begin
      fail($sformatf("%s: failing program ended %s %s", name, evt.kind.name(), evt.status.name()));
    end
    u_phy.target[ce].fail_erase(lun, row_of(lun, 41, 0));
    run_op(EP_ERASE, ce, lun, 41, 0, epoch, 1'b0, 1'b0, evt);
    if (evt.kind == EVT_DONE && evt.status == ST_ERASE_FAIL) begin
      pass($sformatf("%s: erase fail reported", name));
    end else begin
      fail($sformatf("%s: failing erase ended %s %s", name, evt.kind.name(), evt.status.name()));
    end
  endtask

  // two luns of one ce, reads and programs overlapping
  task automatic lun_worker(input int unsigned ce, input int unsigned lun, input int unsigned epoch,
                            input int unsigned ops, input int unsigned seed);
    int unsigned state;
    state = seed;
    for (int i = 0; i < ops; i++) begin
      int unsigned page;
      state = state * 1103515245 + 12345;
      page = (state >> 16) % 4;
      if (i < 2 || ((state >> 8) & 1)) begin
        program_page(ce, lun, 60 + lun, page + 4 * i, epoch, 1'(lun), 1'b0,
            $sformatf("ce%0d lun%0d op%0d", ce, lun, i));
        read_page_check(ce, lun, 60 + lun, page + 4 * i, epoch, 1'(lun), 1'b0,
            $sformatf("ce%0d lun%0d op%0d", ce, lun, i));
      end else begin
        read_page_check(ce, lun, 60 + lun, page, epoch, 1'(lun), 1'b0,
            $sformatf("ce%0d lun%0d op%0d", ce, lun, i));
      end
    end
  endtask

  // one multi-plane op, buffer 0 for the first half and buffer 1 for the second
  task automatic issue_pair(input pnf_entry_e entry, input int unsigned ce, input int unsigned lun,
                            input int unsigned block, input int unsigned pair_block,
                            input int unsigned page, input int unsigned epoch,
                            output int unsigned tag, output int unsigned pair_tag);
    pnf_seq_op_t op;
    tag = next_tag;
    pair_tag = next_tag + 1;
    next_tag += 2;
    for (int t = 0; t < 2; t++) begin
      evt_of_tag.delete(tag + t);
      landed_of_tag.delete(tag + t);
      aborts_of_tag.delete(tag + t);
    end
    op = '0;
    op.tag = TAG_W'(tag);
    op.entry = entry;
    op.lun = CLUN_W'({ce[CE_W-1:0], lun[0]});
    op.block = BLOCK_W'(block);
    op.page = PAGE_W'(page);
    op.epoch = EPOCH_W'(epoch);
    op.slot_mask = '1;
    op.pair_valid = 1'b1;
    op.pair_tag = TAG_W'(pair_tag);
    op.pair_block = BLOCK_W'(pair_block);
    op.pair_buf_id = 1'b1;
    issue(op);
  endtask

  task automatic wait_pair(input int unsigned tag, input int unsigned pair_tag, output pnf_seq_evt_t evt,
                           output pnf_seq_evt_t pair_evt);
    longint unsigned start;
    start = cycle;
    while (!(evt_of_tag.exists(tag) && evt_of_tag.exists(pair_tag)) && cycle < start + 400_000) begin
      @(posedge clk);
    end
    evt = '0;
    pair_evt = '0;
    if (evt_of_tag.exists(tag) && evt_of_tag.exists(pair_tag)) begin
      evt = evt_of_tag[tag];
      pair_evt = evt_of_tag[pair_tag];
    end else begin
      fail($sformatf("pair %0d and %0d got %0d events", tag, pair_tag,
          int'(evt_of_tag.exists(tag)) + int'(evt_of_tag.exists(pair_tag))));
    end
  endtask

  // pairs on ce 6 lun 1 with the slow profile, its mate streaming reads
  task automatic pair_cases();
    pnf_seq_evt_t evt;
    pnf_seq_evt_t pair_evt;
    int unsigned  tag;
    int unsigned  pair_tag;
    page_t        data_a;
    page_t        data_b;
    page_t        got;
    int unsigned  confirms;

    data_a = random_page();
    data_b = random_page();
    fill_buffer(1'b0, data_a);
    fill_buffer(1'b1, data_b);
    u_phy.target[6].fail_program(1, row_of(1, 81, 2));
    fork
      for (int i = 0; i < 3; i++) begin
        pnf_seq_evt_t mate_evt;
        run_op(EP_READ, 6, 0, 90, i, 3, 1'b0, 1'b0, mate_evt);
      end
      begin
        issue_pair(EP_PROGRAM, 6, 1, 80, 81, 2, 3, tag, pair_tag);
        wait_pair(tag, pair_tag, evt, pair_evt);
      end
    join
    if (evt.kind == EVT_DONE && evt.status == ST_SUCCESS && pair_evt.kind == EVT_DONE
        && pair_evt.status == ST_PROGRAM_FAIL && pair_evt.nand_status[0] && !evt.nand_status[0]
        && page_mismatches(u_phy.target[6].read_page(1, row_of(1, 80, 2)), data_a) == 0
        && !u_phy.target[6].page_written(1, row_of(1, 81, 2))) begin
      pass("pair: program pair with a failing second plane reports each plane");
    end else begin
      fail($sformatf("pair: program pair ended %s %s and %s %s", evt.kind.name(), evt.status.name(),
          pair_evt.kind.name(), pair_evt.status.name()));
    end

    u_phy.target[6].write_page(1, row_of(1, 81, 2), data_b);
    issue_pair(EP_READ, 6, 1, 81, 80, 2, 3, tag, pair_tag);
    wait_pair(tag, pair_tag, evt, pair_evt);
    read_buffer(1'b0, got);
    if (evt.kind == EVT_DOUT_DONE && pair_evt.kind == EVT_DOUT_DONE && page_mismatches(got, data_b) == 0
        && landed_of_tag[tag] == SLOTS_PER_PAGE && landed_of_tag[pair_tag] == SLOTS_PER_PAGE) begin
      read_buffer(1'b1, got);
      if (page_mismatches(got, data_a) == 0) begin
        pass("pair: read pair returns each plane into its own buffer");
      end else begin
        fail("pair: read pair second plane data");
      end
    end else begin
      fail($sformatf("pair: read pair ended %s %s", evt.kind.name(), pair_evt.kind.name()));
    end

    // write protect fails both planes
    @(negedge clk);
    cfg_wp = 1'b1;
    issue_pair(EP_ERASE, 6, 1, 80, 81, 0, 3, tag, pair_tag);
    wait_pair(tag, pair_tag, evt, pair_evt);
    @(negedge clk);
    cfg_wp = 1'b0;
    if (evt.status == ST_WRITE_PROTECTED && pair_evt.status == ST_WRITE_PROTECTED
        && u_phy.target[6].page_written(1, row_of(1, 80, 2))) begin
      pass("pair: write-protected erase pair reports both planes");
    end else begin
      fail($sformatf("pair: write-protected erase pair ended %s %s", evt.status.name(),
          pair_evt.status.name()));
    end

    // a hung read times out both halves and aborts both data-outs
    u_phy.target[6].hang_next(1, KIND_READ);
    issue_pair(EP_READ, 6, 1, 80, 81, 2, 3, tag, pair_tag);
    wait_pair(tag, pair_tag, evt, pair_evt);
    if (evt.kind == EVT_TIMEOUT && pair_evt.kind == EVT_TIMEOUT && evt.status == ST_TIMEOUT
        && pair_evt.status == ST_TIMEOUT && aborts_of_tag.exists(tag) && aborts_of_tag.exists(pair_tag)) begin
      pass("pair: timed-out read pair ends both halves and aborts both data-outs");
    end else begin
      fail($sformatf("pair: timed-out read pair ended %s %s", evt.kind.name(), pair_evt.kind.name()));
    end
    run_op(EP_LUN_RESET, 6, 1, 0, 0, 3, 1'b0, 1'b0, evt);

    // a target reset in the busy time aborts both halves
    confirms = u_phy.target[6].cmd_count[8'h10];
    issue_pair(EP_PROGRAM, 6, 1, 82, 83, 0, 3, tag, pair_tag);
    while (!u_phy.target[6].lun[1].busy(u_phy.now)
           || (u_phy.target[6].cmd_count[8'h10] == confirms)) begin
      @(posedge clk);
    end
    run_op(EP_RESET, 6, 1, 0, 0, 3, 1'b0, 1'b0, evt);
    wait_pair(tag, pair_tag, evt, pair_evt);
    if (evt.kind == EVT_RESET_ABORT && pair_evt.kind == EVT_RESET_ABORT
        && evt.status == ST_ABORTED_BY_RESET && pair_evt.status == ST_ABORTED_BY_RESET) begin
      pass("pair: target reset aborts both halves of a busy program pair");
    end else begin
      fail($sformatf("pair: reset of a program pair ended %s %s", evt.kind.name(), pair_evt.kind.name()));
    end
  endtask

  task automatic timeout_case(input int unsigned ce, input pnf_entry_e entry, input busy_kind_e hang,
                              input pnf_seq_evt_e want_kind, input string name);
    pnf_seq_evt_t evt;
    u_phy.target[ce].hang_next(0, hang);
    if (entry == EP_PROGRAM) begin
      fill_buffer(1'b0, random_page());
    end
    run_op(entry, ce, 0, 90, 2, 0, 1'b0, 1'b0, evt);
    if (evt.kind == want_kind && evt.status == ST_TIMEOUT) begin
      pass($sformatf("busy timeout of %s", name));
    end else begin
      fail($sformatf("busy timeout of %s ended %s %s", name, evt.kind.name(), evt.status.name()));
    end
    run_op(EP_LUN_RESET, ce, 0, 0, 0, 0, 1'b0, 1'b0, evt);
    if (evt.kind != EVT_DONE || u_phy.target[ce].lun[0].busy(u_phy.now)) begin
      fail($sformatf("die reset after %s timeout ended %s %s", name, evt.kind.name(), evt.status.name()));
    end
    run_op(EP_READ_STATUS, ce, 0, 0, 0, 0, 1'b0, 1'b0, evt);
    if (evt.kind != EVT_DONE || evt.result[7:0] != 8'hC0) begin
      fail($sformatf("status after %s timeout and reset is %h", name, evt.result));
    end
  endtask

  initial begin
    pnf_seq_evt_t evt;
    int unsigned  polls_before;
    int unsigned  reselects_before;
    int unsigned  reselects_din_before;

    rst_n = 1'b0;
    cycle = 0;
    passes = 0;
    fails = 0;
    next_tag = 8'd1;
    op_lock = new(1);
    buf_lock = new(1);
    cfg_init_done = 1'b0;
    cfg_wp = 1'b0;
    cfg_ce_enable = '1;
    sched_seq_valid = 1'b0;
    sched_seq_op = '0;
    sched_seq_evt_ready = 1'b1;
    dmover_seq_evt_ready = 1'b1;
    dmover_pbuf_valid = 1'b0;
    dmover_pbuf_req = '0;
    void'($urandom(32'h5eed_0003));

    cfg_profile[0] = test_profile(1'b0);
    cfg_profile[1] = test_profile(1'b1);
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

    u_phy.times.t_r = 2000;
    u_phy.times.t_prog = 8000;
    u_phy.times.t_bers = 12000;
    u_phy.times.t_rst = 500;
    u_phy.times.t_feat = 200;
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
    if (seq_init_done) begin
      pass("reset program on every chip enable");
    end else begin
      fail("seq_init_done never rose");
    end

    // basic sequences with both banks
    basic_sequences(0, 0, 0, "ce0 lun0 epoch 0");
    basic_sequences(1, 1, 3, "ce1 lun1 epoch 3 slow profile");

    // scrambled round trip
    program_page(5, 0, 12, 7, 2, 1'b1, 1'b1, "ce5 scrambled");
    read_page_check(5, 0, 12, 7, 2, 1'b0, 1'b1, "ce5 scrambled");

    // both luns of a ce interleaved
    reselects_before = u_phy.target[2].cmd_count[8'h06];
    reselects_din_before = u_phy.target[2].cmd_count[8'h85];
    fork
      lun_worker(2, 0, 4, 6, 11);
      lun_worker(2, 1, 5, 6, 29);
    join
    $display("ce2 reselects: %0d 06h, %0d 85h",
        u_phy.target[2].cmd_count[8'h06] - reselects_before,
        u_phy.target[2].cmd_count[8'h85] - reselects_din_before);
    if (u_phy.target[2].cmd_count[8'h06] > reselects_before
        && u_phy.target[2].cmd_count[8'h85] > reselects_din_before) begin
      pass("interleaved luns preempted and reselected");
    end else begin
      fail("interleaved luns never needed a reselect");
    end

    // read on a ce whose other lun is programming
    u_phy.times.t_prog = 60_000;
    program_page(3, 1, 70, 0, 6, 1'b0, 1'b0, "ce3 lun1 first page");
    polls_before = u_phy.target[3].cmd_count[8'h78];
    fork
      program_page(3, 0, 71, 0, 6, 1'b0, 1'b0, "ce3 lun0 long program");
      begin
        repeat (12_000) @(posedge clk);
        read_page_check(3, 1, 70, 0, 7, 1'b1, 1'b0, "ce3 lun1 read while lun0 programs");
        if (u_phy.target[3].lun[0].busy(u_phy.now)) begin
          pass("read finished while the ce mate was still busy");
        end else begin
          fail("ce mate finished before the read, poll path not covered");
        end
      end
    join
    $display("ce3 78h polls: %0d", u_phy.target[3].cmd_count[8'h78] - polls_before);
    u_phy.times.t_prog = 8000;

    pair_cases();

    // busy timeout of each class
    timeout_case(4, EP_READ, KIND_READ, EVT_TIMEOUT, "read");
    timeout_case(4, EP_PROGRAM, KIND_PROGRAM, EVT_TIMEOUT, "program");
    timeout_case(4, EP_ERASE, KIND_ERASE, EVT_TIMEOUT, "erase");
    timeout_case(4, EP_FEATURE, KIND_FEATURE, EVT_TIMEOUT, "set features");
    timeout_case(4, EP_RESET, KIND_RESET, EVT_TIMEOUT, "reset");

    repeat (100) @(posedge clk);
    if (u_phy.total_errors() == 0) begin
      pass("nand and phy model checks");
    end else begin
      fail($sformatf("%0d nand or phy model errors", u_phy.total_errors()));
    end
    $display("model checks: %0d count, %0d vector, %0d epoch, %0d gap, %0d busy",
        u_phy.count_errors, u_phy.vector_errors, u_phy.epoch_errors, u_phy.gap_errors,
        u_phy.target[0].busy_errors + u_phy.target[1].busy_errors + u_phy.target[2].busy_errors
        + u_phy.target[3].busy_errors + u_phy.target[4].busy_errors);

    if (fails == 0) begin
      $display("PASS pnf_chan");
    end else begin
      $display("FAIL pnf_chan");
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

module tb_pnf_seq_chan;
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
  import pnf_seq_default_pkg::*;
  import pnf_nand_model_pkg::*;

  localparam int unsigned NUM_CE = RING_NUM_CE;
  localparam longint unsigned WATCHDOG = 2_000_000;

  // suspend and resume programs behind the reset contents
  localparam int unsigned PC_SUSPEND = 52;
  localparam int unsigned PC_RESUME = 57;

  logic clk;
  logic rst_n;
  longint unsigned now;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    now <= now + 1;
  end

  // channel
  logic                    cfg_init_done;
  pnf_profile_t     [1:0]  cfg_profile;
  pnf_entry_table_t [1:0]  cfg_entries;
  logic [NUM_CE-1:0]       cfg_ce_enable;
  logic                    seq_cfg_mi_req;
  logic                    seq_cfg_mi_bank;
  logic [SEQ_PC_W-1:0]     seq_cfg_mi_pc;
  logic [31:0]             cfg_seq_mi_data;
  logic                    seq_cfg_retry_req;
  logic                    seq_cfg_retry_soft;
  logic                    seq_cfg_retry_bank;
  logic [CLUN_W-1:0]       seq_cfg_retry_lun;
  logic [RETRY_STEP_W-1:0] seq_cfg_retry_step;
  logic [31:0]             cfg_seq_retry_data;
  logic                    seq_init_done;
  logic                    sched_seq_valid;
  logic                    seq_sched_ready;
  pnf_seq_op_t             sched_seq_op;
  logic                    seq_sched_evt_valid;
  logic                    sched_seq_evt_ready;
  pnf_seq_evt_t            seq_sched_evt;
  logic                    seq_dmover_evt_valid;
  logic                    dmover_seq_evt_ready;
  pnf_seq_dm_evt_t         seq_dmover_evt;
  logic                    dmover_pbuf_valid;
  logic                    pbuf_dmover_ready;
  pnf_pbuf_req_t           dmover_pbuf_req;
  logic                    pbuf_dmover_rvalid;
  logic [WORD_BITS-1:0]    pbuf_dmover_rdata;
  logic                    pbuf_dec_ready;
  logic                    pbuf_dec_rvalid;
  logic [WORD_BITS-1:0]    pbuf_dec_rdata;
  logic                    pbuf_enc_ready;
  logic                    pbuf_enc_rvalid;
  logic [WORD_BITS-1:0]    pbuf_enc_rdata;
  logic [NUM_CE-1:0]       phy_ce_n;
  logic                    phy_cle;
  logic                    phy_ale;
  logic                    phy_we_n;
  logic                    phy_re_n;
  logic                    phy_wp_n;
  logic                    phy_dq_oe;
  logic [DQ_W-1:0]         phy_dq_out;
  logic                    phy_dq_out_valid;
  logic [DQ_W-1:0]         phy_dq_in;
  logic                    phy_dq_in_valid;
  logic [NUM_CE-1:0]       phy_rb_n;
  logic [EPOCH_W-1:0]      phy_epoch;
  pnf_cyc_type_e           phy_cyc_type;
  logic [1:0]              phy_phase;
  logic                    phy_phase_start;

  pnf_chan #(
    .NUM_CE(NUM_CE)
  ) u_chan (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_init_done       (cfg_init_done),
    .cfg_profile         (cfg_profile),
    .cfg_entries         (cfg_entries),
    .cfg_ce_enable       (cfg_ce_enable),
    .cfg_wp              (1'b0),
    .seq_cfg_mi_req      (seq_cfg_mi_req),
    .seq_cfg_mi_bank     (seq_cfg_mi_bank),
    .seq_cfg_mi_pc       (seq_cfg_mi_pc),
    .cfg_seq_mi_data     (cfg_seq_mi_data),
    .seq_cfg_retry_req   (seq_cfg_retry_req),
    .seq_cfg_retry_soft  (seq_cfg_retry_soft),
    .seq_cfg_retry_bank  (seq_cfg_retry_bank),
    .seq_cfg_retry_lun   (seq_cfg_retry_lun),
    .seq_cfg_retry_step  (seq_cfg_retry_step),
    .cfg_seq_retry_data  (cfg_seq_retry_data),
    .seq_init_done       (seq_init_done),
    .sched_seq_valid     (sched_seq_valid),
    .seq_sched_ready     (seq_sched_ready),
    .sched_seq_op        (sched_seq_op),
    .seq_sched_evt_valid (seq_sched_evt_valid),
    .sched_seq_evt_ready (sched_seq_evt_ready),
    .seq_sched_evt       (seq_sched_evt),
    .seq_dmover_evt_valid(seq_dmover_evt_valid),
    .dmover_seq_evt_ready(dmover_seq_evt_ready),
    .seq_dmover_evt      (seq_dmover_evt),
    .dec_pbuf_valid      (1'b0),
    .pbuf_dec_ready      (pbuf_dec_ready),
    .dec_pbuf_req        ('0),
    .pbuf_dec_rvalid     (pbuf_dec_rvalid),
    .pbuf_dec_rdata      (pbuf_dec_rdata),
    .enc_pbuf_valid      (1'b0),
    .pbuf_enc_ready      (pbuf_enc_ready),
    .enc_pbuf_req        ('0),
    .pbuf_enc_rvalid     (pbuf_enc_rvalid),
    .pbuf_enc_rdata      (pbuf_enc_rdata),
    .dmover_pbuf_valid   (dmover_pbuf_valid),
    .pbuf_dmover_ready   (pbuf_dmover_ready),
    .dmover_pbuf_req     (dmover_pbuf_req),
    .pbuf_dmover_rvalid  (pbuf_dmover_rvalid),
    .pbuf_dmover_rdata   (pbuf_dmover_rdata),
    .phy_ce_n            (phy_ce_n),
    .phy_cle             (phy_cle),
    .phy_ale             (phy_ale),
    .phy_we_n            (phy_we_n),
    .phy_re_n            (phy_re_n),
    .phy_wp_n            (phy_wp_n),
    .phy_dq_oe           (phy_dq_oe),
    .phy_dq_out          (phy_dq_out),
    .phy_dq_out_valid    (phy_dq_out_valid),
    .phy_dq_in           (phy_dq_in),
    .phy_dq_in_valid     (phy_dq_in_valid),
    .phy_rb_n            (phy_rb_n),
    .phy_epoch           (phy_epoch),
    .phy_cyc_type        (phy_cyc_type),
    .phy_phase           (phy_phase),
    .phy_phase_start     (phy_phase_start)
  );

  pnf_phy_model #(
    .NUM_CE(NUM_CE)
  ) u_phy (
    .clk             (clk),
    .rst_n           (rst_n),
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

  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit ok, input string name);
    if (ok) begin
      passed++;
      $display("PASS chan %s", name);
    end else begin
      failed++;
      $display("FAIL chan %s", name);
    end
  endtask

  // configuration
  function automatic logic [31:0] table_mi(input logic [SEQ_PC_W-1:0] pc);
    unique case (int'(pc))
      PC_SUSPEND + 0: return mi_cmd(8'h61);
      PC_SUSPEND + 1: return mi_addr(ADDR_ROW, 8'h00);
      PC_SUSPEND + 2: return mi_wait(TO_SUSPEND);
      PC_SUSPEND + 3: return mi_poll(1'b1, 1'b0, 1'b1);
      PC_RESUME + 0: return mi_cmd(8'hD2);
      PC_RESUME + 1: return mi_addr(ADDR_ROW, 8'h00);
      default: return default_mi(pc);
    endcase
  endfunction

  // retry entries tell the bank, lun and step they were read for
  function automatic logic [31:0] retry_entry(input logic bank, input logic [CLUN_W-1:0] lun,
                                              input logic [RETRY_STEP_W-1:0] step);
    return {8'h5A, 7'd0, bank, 4'd0, lun, 4'd0, step};
  endfunction

  always @(posedge clk) begin
    if (seq_cfg_mi_req) begin
      cfg_seq_mi_data <= table_mi(seq_cfg_mi_pc);
    end
    if (seq_cfg_retry_req) begin
      cfg_seq_retry_data <= retry_entry(seq_cfg_retry_bank, seq_cfg_retry_lun, seq_cfg_retry_step);
    end
  end

  // events
  pnf_seq_evt_t evt_log [$];
  int unsigned  landed [int unsigned];
  int unsigned  evt_op_count [int unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_seq_evt_ready <= 1'b0;
      dmover_seq_evt_ready <= 1'b0;
    end else begin
      sched_seq_evt_ready <= ($urandom_range(99) < 80);
      dmover_seq_evt_ready <= ($urandom_range(99) < 80);
      if (seq_sched_evt_valid && sched_seq_evt_ready) begin
        evt_log.push_back(seq_sched_evt);
        evt_op_count[{seq_sched_evt.entry, seq_sched_evt.tag}] =
            evt_op_count.exists({seq_sched_evt.entry, seq_sched_evt.tag})
            ? evt_op_count[{seq_sched_evt.entry, seq_sched_evt.tag}] + 1 : 1;
      end
      if (seq_dmover_evt_valid && dmover_seq_evt_ready && (seq_dmover_evt.kind == DM_SLOT_LANDED)) begin
        landed[seq_dmover_evt.tag] = (landed.exists(seq_dmover_evt.tag) ? landed[seq_dmover_evt.tag] : 0)
                                     | (1 << seq_dmover_evt.slot);
      end
    end
  end

  // page buffer access through the data-mover port
  logic [WORD_BITS-1:0] read_back [BUF_WORDS];

  task automatic buffer_write(input bit b, input int unsigned seed);
    for (int w = 0; w < BUF_WORDS; w++) begin
      @(negedge clk);
      dmover_pbuf_valid = 1'b1;
      dmover_pbuf_req.we = 1'b1;
      dmover_pbuf_req.buf_id = b;
      dmover_pbuf_req.addr = BUF_ADDR_W'(w);
      for (int k = 0; k < 8; k++) begin
        dmover_pbuf_req.wdata[k*32+:32] = $urandom(seed + w * 8 + k);
      end
      while (!pbuf_dmover_ready) begin
        @(negedge clk);
      end
    end
    @(negedge clk);
    dmover_pbuf_valid = 1'b0;
  endtask

  task automatic buffer_read(input bit b);
    int unsigned got;
    got = 0;
    fork
      begin
        for (int w = 0; w < BUF_WORDS; w++) begin
          @(negedge clk);
          dmover_pbuf_valid = 1'b1;
          dmover_pbuf_req.we = 1'b0;
          dmover_pbuf_req.buf_id = b;
          dmover_pbuf_req.addr = BUF_ADDR_W'(w);
          while (!pbuf_dmover_ready) begin
            @(negedge clk);
          end
        end
        @(negedge clk);
        dmover_pbuf_valid = 1'b0;
      end
      begin
        while (got < BUF_WORDS) begin
          @(posedge clk);
          if (pbuf_dmover_rvalid) begin
            read_back[got] = pbuf_dmover_rdata;
            got++;
          end
        end
      end
    join
  endtask

  function automatic logic [31:0] keystream_seed(input logic [ROW_W-1:0] row, input int unsigned slot);
    return {row ^ 24'h9E3779, 4'(slot), 4'b0001};
  endfunction

  function automatic logic [31:0] advance(input logic [31:0] s);
    logic [31:0] v;
    v = s;
    repeat (32) begin
      v = v[0] ? ((v >> 1) ^ 32'hE000_0200) : (v >> 1);
    end
    return v;
  endfunction

  task automatic send_op(input pnf_seq_op_t op);
    @(negedge clk);
    sched_seq_valid = 1'b1;
    sched_seq_op = op;
    while (!seq_sched_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    sched_seq_valid = 1'b0;
  endtask

  task automatic wait_evt(input int unsigned tag, output pnf_seq_evt_t evt);
    bit found;
    found = 1'b0;
    while (!found) begin
      foreach (evt_log[i]) begin
        if (evt_log[i].tag == TAG_W'(tag)) begin
          evt = evt_log[i];
          found = 1'b1;
        end
      end
      if (!found) begin
        @(posedge clk);
      end
    end
  endtask

  function automatic pnf_seq_op_t make_op(input int unsigned tag, input pnf_entry_e entry,
                                          input int unsigned ce, input int unsigned lun,
                                          input int unsigned block, input int unsigned page);
    pnf_seq_op_t op;
    op = '0;
    op.tag = TAG_W'(tag);
    op.entry = entry;
    op.lun = CLUN_W'(ce * 2 + lun);
    op.block = BLOCK_W'(block);
    op.page = PAGE_W'(page);
    op.slot_mask = '1;
    return op;
  endfunction

  logic [WORD_BITS-1:0] written [BUF_WORDS];

  function automatic int find_op_evt(input int unsigned tag, input pnf_entry_e entry);
    foreach (evt_log[i]) begin
      if ((evt_log[i].tag == TAG_W'(tag)) && (evt_log[i].entry == entry)) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic wait_op_evt(input int unsigned tag, input pnf_entry_e entry, output pnf_seq_evt_t evt);
    while (find_op_evt(tag, entry) < 0) begin
      @(posedge clk);
    end
    evt = evt_log[find_op_evt(tag, entry)];
  endtask

  // first cycle of a type that the phy interface takes for a ce
  task automatic wait_cycle(input pnf_cyc_type_e ctype, input int unsigned ce);
    do begin
      @(posedge clk);
    end while (!(u_chan.seq_phy_valid && u_chan.phy_seq_ready && (u_chan.seq_phy_cyc.ctype == ctype)
                 && (u_chan.seq_phy_cyc.ce == CE_W'(ce))));
  endtask

  function automatic page_t random_page(input int unsigned seed);
    page_t data;
    data = new[PAGE_ARRAY_BYTES / 4];
    foreach (data[i]) begin
      data[i] = $urandom(seed + i);
    end
    return data;
  endfunction

  task automatic load_program_buffer(input bit b, input int unsigned seed);
    buffer_write(b, seed);
    for (int w = 0; w < BUF_WORDS; w++) begin
      for (int k = 0; k < 8; k++) begin
        written[w][k*32+:32] = $urandom(seed + w * 8 + k);
      end
    end
  endtask

  // beats of the last buffer read that differ from a page
  function automatic int unsigned read_mismatches(input page_t want);
    int unsigned count;
    count = 0;
    for (int w = 0; w < BUF_WORDS; w++) begin
      for (int k = 0; k < 8; k++) begin
        if (read_back[w][k*32+:32] != want[w*8+k]) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // beats of a page in the array that differ from the programmed buffer
  function automatic int unsigned program_mismatches(input page_t got);
    int unsigned count;
    count = 0;
    foreach (got[beat]) begin
      if (got[beat] != written[beat/8][(beat%8)*32+:32]) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int unsigned busy_violations();
    int unsigned sum;
    sum = 0;
    for (int c = 0; c < NUM_CE; c++) begin
      sum += u_phy.target[c].busy_errors;
    end
    return sum;
  endfunction

  // beats of an array page that differ from the scrambled seed page
  function automatic int unsigned scrambled_mismatches(input page_t got, input logic [ROW_W-1:0] row,
                                                       input int unsigned seed);
    int unsigned count;
    count = 0;
    for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
      logic [31:0] ks;
      ks = advance(keystream_seed(row, s));
      for (int j = 0; j < BEATS_PER_SLOT; j++) begin
        int unsigned beat;
        beat = s * BEATS_PER_SLOT + j;
        if (got[beat] != ($urandom(seed + beat) ^ ks)) begin
          count++;
        end
        ks = advance(ks);
      end
    end
    return count;
  endfunction

  function automatic pnf_seq_op_t make_pair(input int unsigned tag, input pnf_entry_e entry,
                                            input int unsigned ce, input int unsigned lun,
                                            input int unsigned block, input int unsigned page,
                                            input int unsigned pair_tag, input int unsigned pair_block);
    pnf_seq_op_t op;
    op = make_op(tag, entry, ce, lun, block, page);
    op.pair_valid = 1'b1;
    op.pair_tag = TAG_W'(pair_tag);
    op.pair_block = BLOCK_W'(pair_block);
    op.pair_buf_id = 1'b1;
    return op;
  endfunction

  pnf_seq_evt_t evt;
  pnf_seq_evt_t evt2;
  page_t        page;
  page_t        page2;
  int unsigned  bad;

  initial begin
    rst_n = 1'b0;
    now = 0;
    cfg_init_done = 1'b0;
    cfg_ce_enable = '1;
    sched_seq_valid = 1'b0;
    sched_seq_op = '0;
    dmover_pbuf_valid = 1'b0;
    dmover_pbuf_req = '0;
    for (int b = 0; b < 2; b++) begin
      cfg_profile[b] = default_profile();
      cfg_entries[b] = default_entries();
      cfg_entries[b][EP_SUSPEND] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_SUSPEND)};
      cfg_entries[b][EP_RESUME] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_RESUME)};
    end
    void'($urandom(11));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    cfg_init_done = 1'b1;
    while (!seq_init_done) begin
      @(posedge clk);
    end
    check(u_phy.total_errors() == 0, "init resets accepted by the nand model");

    // scrambled program and read back
    buffer_write(1'b0, 100);
    for (int w = 0; w < BUF_WORDS; w++) begin
      for (int k = 0; k < 8; k++) begin
        written[w][k*32+:32] = $urandom(100 + w * 8 + k);
      end
    end
    begin
      pnf_seq_op_t op;
      logic [ROW_W-1:0] row;
      op = make_op(1, EP_PROGRAM, 2, 1, 5, 7);
      op.scramble = 1'b1;
      send_op(op);
      wait_evt(1, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS), "program succeeds");
      row = ROW_W'((1 << 20) | (5 << 8) | 7);
      page = u_phy.target[2].read_page(1, row);
      bad = 0;
      for (int s = 0; s < SLOTS_PER_PAGE; s++) begin
        logic [31:0] ks;
        ks = advance(keystream_seed(row, s));
        for (int j = 0; j < BEATS_PER_SLOT; j++) begin
          int unsigned beat;
          beat = s * BEATS_PER_SLOT + j;
          if (page[beat] != (written[beat/8][(beat%8)*32+:32] ^ ks)) begin
            bad++;
          end
          ks = advance(ks);
        end
      end
      check(bad == 0, "nand model holds the scrambled page");

      op = make_op(2, EP_READ, 2, 1, 5, 7);
      op.scramble = 1'b1;
      op.buf_id = 1'b1;
      send_op(op);
      wait_evt(2, evt);
      check(evt.kind == EVT_DOUT_DONE, "read finishes");
      buffer_read(1'b1);
      bad = 0;
      for (int w = 0; w < BUF_WORDS; w++) begin
        if (read_back[w] != written[w]) begin
          bad++;
        end
      end
      check((bad == 0) && (landed[2] == 32'hFFFF), "read returns the programmed page");
    end

    // two reads on one ce while a program runs on another ce
    begin
      pnf_seq_op_t op;
      logic [ROW_W-1:0] row0;
      logic [ROW_W-1:0] row1;
      row0 = ROW_W'((0 << 20) | (9 << 8) | 1);
      row1 = ROW_W'((1 << 20) | (10 << 8) | 2);
      page = new[BEATS_PER_PAGE];
      page2 = new[BEATS_PER_PAGE];
      foreach (page[i]) begin
        page[i] = $urandom(300 + i);
        page2[i] = $urandom(400 + i);
      end
      u_phy.target[5].write_page(0, row0, page);
      u_phy.target[5].write_page(1, row1, page2);
      op = make_op(3, EP_READ, 5, 0, 9, 1);
      op.buf_id = 1'b0;
      send_op(op);
      op = make_op(4, EP_READ, 5, 1, 10, 2);
      op.buf_id = 1'b1;
      send_op(op);
      repeat (5000) @(posedge clk);
      op = make_op(5, EP_ERASE, 6, 0, 3, 0);
      send_op(op);
      op = make_op(6, EP_READ_ID, 7, 0, 0, 0);
      send_op(op);
      wait_evt(3, evt);
      wait_evt(4, evt2);
      check((evt.kind == EVT_DOUT_DONE) && (evt2.kind == EVT_DOUT_DONE), "interleaved reads finish");
      buffer_read(1'b0);
      bad = 0;
      for (int w = 0; w < BUF_WORDS; w++) begin
        for (int k = 0; k < 8; k++) begin
          if (read_back[w][k*32+:32] != page[w*8+k]) begin
            bad++;
          end
        end
      end
      buffer_read(1'b1);
      for (int w = 0; w < BUF_WORDS; w++) begin
        for (int k = 0; k < 8; k++) begin
          if (read_back[w][k*32+:32] != page2[w*8+k]) begin
            bad++;
          end
        end
      end
      check(bad == 0, "interleaved read data");
      wait_evt(5, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS), "erase on another ce succeeds");
      wait_evt(6, evt);
      check(evt.result == 32'hB655_D7EC, $sformatf("read id bytes (%08h)", evt.result));
      op = make_op(7, EP_READ_STATUS, 5, 1, 0, 0);
      send_op(op);
      wait_evt(7, evt);
      check(evt.result == 32'hC0, "read status");
    end

    // suspend offered while a program is in data-in, its chunk cut by another ce
    begin
      pnf_seq_op_t      op;
      int unsigned      confirms;
      bit               offered_in_din;
      logic [ROW_W-1:0] prog_row;
      logic [ROW_W-1:0] read_row;
      prog_row = ROW_W'((40 << 8) | 1);
      read_row = ROW_W'((41 << 8) | 2);
      load_program_buffer(1'b0, 500);
      page = random_page(600);
      u_phy.target[3].write_page(0, read_row, page);
      confirms = u_phy.target[3].cmd_count[8'h10];
      send_op(make_op(20, EP_PROGRAM, 3, 0, 40, 1));
      wait_cycle(CYC_DIN, 3);
      repeat (300) @(posedge clk);
      send_op(make_op(21, EP_READ_STATUS, 5, 0, 0, 0));
      send_op(make_op(20, EP_SUSPEND, 3, 0, 40, 1));
      offered_in_din = (u_phy.target[3].cmd_count[8'h10] == confirms);
      op = make_op(22, EP_READ, 3, 0, 41, 2);
      op.buf_id = 1'b1;
      send_op(op);
      wait_op_evt(20, EP_SUSPEND, evt);
      check(offered_in_din && (evt.kind == EVT_SUSPENDED),
            $sformatf("suspend offered in data-in suspends the program after its confirm (%s)", evt.kind.name()));
      wait_op_evt(22, EP_READ, evt);
      buffer_read(1'b1);
      check((evt.kind == EVT_DOUT_DONE) && (read_mismatches(page) == 0), "read during the suspended program");
      send_op(make_op(20, EP_RESUME, 3, 0, 40, 1));
      wait_op_evt(20, EP_PROGRAM, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS)
            && (program_mismatches(u_phy.target[3].read_page(0, prog_row)) == 0),
            "resumed program completes with its data");
      wait_op_evt(21, EP_READ_STATUS, evt);
    end

    // suspend offered while an erase waits to send its command cycles
    begin
      pnf_seq_op_t      op;
      int unsigned      confirms;
      bit               offered_in_cmd;
      logic [ROW_W-1:0] erase_row;
      logic [ROW_W-1:0] read_row;
      erase_row = ROW_W'((1 << 20) | (7 << 8) | 0);
      read_row = ROW_W'((1 << 20) | (8 << 8) | 3);
      page = random_page(700);
      page2 = random_page(800);
      u_phy.target[4].write_page(1, read_row, page);
      u_phy.target[4].write_page(1, erase_row, page2);
      u_phy.target[6].write_page(0, ROW_W'(12 << 8), page2);
      op = make_op(30, EP_READ, 6, 0, 12, 0);
      send_op(op);
      wait_cycle(CYC_DOUT, 6);
      confirms = u_phy.target[4].cmd_count[8'hD0];
      send_op(make_op(31, EP_ERASE, 4, 1, 7, 0));
      send_op(make_op(31, EP_SUSPEND, 4, 1, 7, 0));
      offered_in_cmd = (u_phy.target[4].cmd_count[8'hD0] == confirms);
      op = make_op(32, EP_READ, 4, 1, 8, 3);
      op.buf_id = 1'b1;
      send_op(op);
      wait_op_evt(31, EP_SUSPEND, evt);
      check(offered_in_cmd && (evt.kind == EVT_SUSPENDED),
            $sformatf("suspend offered before the erase confirm suspends the erase (%s)", evt.kind.name()));
      wait_op_evt(32, EP_READ, evt);
      buffer_read(1'b1);
      check((evt.kind == EVT_DOUT_DONE) && (read_mismatches(page) == 0)
            && (u_phy.target[4].lun[1].read_started_at >= u_phy.target[4].lun[1].suspend_ready_at),
            "read runs inside the erase suspension");
      send_op(make_op(31, EP_RESUME, 4, 1, 7, 0));
      wait_op_evt(31, EP_ERASE, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS) && !u_phy.target[4].page_written(1, erase_row),
            "resumed erase completes");
      wait_op_evt(30, EP_READ, evt);
    end

    // suspend offered while a program that has turned ready waits for its status poll
    begin
      pnf_seq_op_t      op;
      int unsigned      suspends;
      int unsigned      polls;
      bit               offered_after_ready;
      logic [ROW_W-1:0] prog_row;
      logic [ROW_W-1:0] read_row;
      prog_row = ROW_W'((50 << 8) | 4);
      read_row = ROW_W'((51 << 8) | 5);
      load_program_buffer(1'b0, 900);
      page = random_page(1000);
      u_phy.target[1].write_page(0, read_row, page);
      u_phy.target[6].write_page(0, ROW_W'(13 << 8), page2);
      suspends = u_phy.target[1].cmd_count[8'h61];
      send_op(make_op(40, EP_PROGRAM, 1, 0, 50, 4));
      while (!u_phy.target[1].lun[0].busy(u_phy.now)) begin
        @(posedge clk);
      end

      // a read on ce 6 keeps the bus streaming when the program turns ready
      while (u_phy.target[1].lun[0].busy_until > u_phy.now + 5500) begin
        @(posedge clk);
      end
      send_op(make_op(43, EP_READ, 6, 0, 13, 0));
      while (u_phy.target[1].lun[0].busy(u_phy.now)) begin
        @(posedge clk);
      end
      polls = u_phy.target[1].cmd_count[8'h78];
      repeat (10) @(posedge clk);
      send_op(make_op(40, EP_SUSPEND, 1, 0, 50, 4));
      offered_after_ready = (u_phy.target[1].cmd_count[8'h78] == polls);
      op = make_op(41, EP_READ, 1, 0, 51, 5);
      op.buf_id = 1'b1;
      send_op(op);
      wait_op_evt(40, EP_SUSPEND, evt);
      wait_op_evt(40, EP_PROGRAM, evt2);
      check(offered_after_ready && (evt.kind == EVT_NOT_SUSPENDED) && (evt.status == ST_SUCCESS)
            && (find_op_evt(40, EP_SUSPEND) < find_op_evt(40, EP_PROGRAM)),
            $sformatf("suspend after ready reports not suspended ahead of the program (%s)", evt.kind.name()));
      check((evt2.kind == EVT_DONE) && (evt2.status == ST_SUCCESS)
            && (program_mismatches(u_phy.target[1].read_page(0, prog_row)) == 0)
            && (u_phy.target[1].cmd_count[8'h61] == suspends),
            "finished program completes once with no suspend command on the bus");
      wait_op_evt(41, EP_READ, evt);
      buffer_read(1'b1);
      check((evt.kind == EVT_DOUT_DONE) && (read_mismatches(page) == 0), "read after the finished program");
      wait_op_evt(43, EP_READ, evt);
    end

    // multi-plane pairs on ce 7, plane 0 on even blocks
    begin
      pnf_seq_op_t      op;
      logic [ROW_W-1:0] row_a;
      logic [ROW_W-1:0] row_b;
      int unsigned      cmds_before [256];
      int unsigned      cmds_after [256];
      row_a = ROW_W'((60 << 8) | 3);
      row_b = ROW_W'((61 << 8) | 3);
      buffer_write(1'b0, 1100);
      buffer_write(1'b1, 1200);
      cmds_before = u_phy.target[7].cmd_count;
      op = make_pair(60, EP_PROGRAM, 7, 0, 60, 3, 61, 61);
      op.scramble = 1'b1;
      send_op(op);
      wait_op_evt(61, EP_PROGRAM, evt2);
      wait_op_evt(60, EP_PROGRAM, evt);
      cmds_after = u_phy.target[7].cmd_count;
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS) && (evt2.kind == EVT_DONE)
            && (evt2.status == ST_SUCCESS) && (find_op_evt(60, EP_PROGRAM) + 1 == find_op_evt(61, EP_PROGRAM)),
            "program pair completes each half, first half first");
      check((scrambled_mismatches(u_phy.target[7].read_page(0, row_a), row_a, 1100) == 0)
            && (scrambled_mismatches(u_phy.target[7].read_page(0, row_b), row_b, 1200) == 0),
            "program pair writes both planes, each with its own keystream");
      check((cmds_after[8'h80] - cmds_before[8'h80] == 2) && (cmds_after[8'h11] - cmds_before[8'h11] == 1)
            && (cmds_after[8'h10] - cmds_before[8'h10] == 1) && (cmds_after[8'h78] - cmds_before[8'h78] >= 2),
            $sformatf("program pair is 80h-11h, 80h-10h and a 78h per plane (%0d %0d %0d %0d)",
                      cmds_after[8'h80] - cmds_before[8'h80], cmds_after[8'h11] - cmds_before[8'h11],
                      cmds_after[8'h10] - cmds_before[8'h10], cmds_after[8'h78] - cmds_before[8'h78]));

      // read the pair back with plane 1 as the first half
      cmds_before = u_phy.target[7].cmd_count;
      op = make_pair(62, EP_READ, 7, 0, 61, 3, 63, 60);
      op.scramble = 1'b1;
      send_op(op);
      wait_op_evt(63, EP_READ, evt2);
      wait_op_evt(62, EP_READ, evt);
      cmds_after = u_phy.target[7].cmd_count;
      check((evt.kind == EVT_DOUT_DONE) && (evt2.kind == EVT_DOUT_DONE)
            && (landed[62] == 32'hFFFF) && (landed[63] == 32'hFFFF),
            "read pair ends each half with EVT_DOUT_DONE and lands 16 slots for each tag");
      buffer_read(1'b0);
      bad = read_mismatches(random_page(1200));
      buffer_read(1'b1);
      bad += read_mismatches(random_page(1100));
      check(bad == 0, $sformatf("read pair data of both planes (%0d beats wrong)", bad));
      check((cmds_after[8'h32] - cmds_before[8'h32] == 1) && (cmds_after[8'h30] - cmds_before[8'h30] == 1)
            && (cmds_after[8'h06] - cmds_before[8'h06] >= 2),
            $sformatf("read pair is 00h-32h, 00h-30h and a 06h-E0h per plane (%0d %0d %0d)",
                      cmds_after[8'h32] - cmds_before[8'h32], cmds_after[8'h30] - cmds_before[8'h30],
                      cmds_after[8'h06] - cmds_before[8'h06]));

      // erase pair whose second half fails
      u_phy.target[7].fail_erase(0, row_b);
      cmds_before = u_phy.target[7].cmd_count;
      send_op(make_pair(64, EP_ERASE, 7, 0, 60, 0, 65, 61));
      wait_op_evt(65, EP_ERASE, evt2);
      wait_op_evt(64, EP_ERASE, evt);
      cmds_after = u_phy.target[7].cmd_count;
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS) && !evt.nand_status[0]
            && (evt2.kind == EVT_DONE) && (evt2.status == ST_ERASE_FAIL) && evt2.nand_status[0],
            $sformatf("erase pair with a failing plane reports each plane (%s %s)",
                      evt.status.name(), evt2.status.name()));
      check(!u_phy.target[7].page_written(0, row_a) && u_phy.target[7].page_written(0, row_b)
            && (cmds_after[8'h60] - cmds_before[8'h60] == 2) && (cmds_after[8'hD0] - cmds_before[8'hD0] == 1),
            "erase pair is 60h-60h-D0h and erases only the good plane");

      // program pair whose first half fails
      row_a = ROW_W'((62 << 8) | 5);
      row_b = ROW_W'((63 << 8) | 5);
      u_phy.target[7].fail_program(0, row_a);
      send_op(make_pair(66, EP_PROGRAM, 7, 0, 62, 5, 67, 63));
      wait_op_evt(67, EP_PROGRAM, evt2);
      wait_op_evt(66, EP_PROGRAM, evt);
      check((evt.status == ST_PROGRAM_FAIL) && (evt2.status == ST_SUCCESS)
            && !u_phy.target[7].page_written(0, row_a)
            && (read_mismatches(u_phy.target[7].read_page(0, row_b)) == 0),
            $sformatf("program pair with a failing plane reports each plane (%s %s)",
                      evt.status.name(), evt2.status.name()));
    end

    // a failing erase keeps its FAIL through a suspension with a read inside
    begin
      pnf_seq_op_t      op;
      logic [ROW_W-1:0] erase_row;
      logic [ROW_W-1:0] read_row;
      erase_row = ROW_W'((1 << 20) | (20 << 8));
      read_row = ROW_W'((1 << 20) | (21 << 8) | 1);
      page = random_page(1300);
      u_phy.target[5].write_page(1, read_row, page);
      u_phy.target[5].write_page(1, erase_row, page);
      u_phy.target[5].fail_erase(1, erase_row);
      send_op(make_op(70, EP_ERASE, 5, 1, 20, 0));
      while (!u_phy.target[5].lun[1].busy(u_phy.now)) begin
        @(posedge clk);
      end
      send_op(make_op(70, EP_SUSPEND, 5, 1, 20, 0));
      op = make_op(71, EP_READ, 5, 1, 21, 1);
      op.buf_id = 1'b1;
      send_op(op);
      wait_op_evt(70, EP_SUSPEND, evt);
      wait_op_evt(71, EP_READ, evt2);
      buffer_read(1'b1);
      check((evt.kind == EVT_SUSPENDED) && (evt2.kind == EVT_DOUT_DONE) && (read_mismatches(page) == 0),
            "read inside the suspension of a failing erase");
      send_op(make_op(70, EP_RESUME, 5, 1, 20, 0));
      wait_op_evt(70, EP_ERASE, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_ERASE_FAIL) && evt.nand_status[0]
            && u_phy.target[5].page_written(1, erase_row),
            $sformatf("failing erase keeps its FAIL through a suspension (%s)", evt.status.name()));
    end

    // a suspended program that will fail shows no FAIL while it is suspended
    begin
      logic [ROW_W-1:0] prog_row;
      bit [7:0]         status;
      prog_row = ROW_W'((22 << 8) | 2);
      load_program_buffer(1'b0, 1400);
      u_phy.target[2].fail_program(0, prog_row);
      send_op(make_op(72, EP_PROGRAM, 2, 0, 22, 2));
      while (!u_phy.target[2].lun[0].busy(u_phy.now)) begin
        @(posedge clk);
      end
      send_op(make_op(72, EP_SUSPEND, 2, 0, 22, 2));
      wait_op_evt(72, EP_SUSPEND, evt);
      status = u_phy.target[2].status_byte(0, u_phy.now);
      check((evt.kind == EVT_SUSPENDED) && status[6] && status[2] && !status[0] && !evt.nand_status[0],
            $sformatf("failing program shows no FAIL while suspended (status %02h, event %02h)", status,
                      evt.nand_status));
      send_op(make_op(72, EP_RESUME, 2, 0, 22, 2));
      wait_op_evt(72, EP_PROGRAM, evt);
      status = u_phy.target[2].status_byte(0, u_phy.now);
      check((evt.kind == EVT_DONE) && (evt.status == ST_PROGRAM_FAIL) && evt.nand_status[0] && status[0]
            && !status[2] && !u_phy.target[2].page_written(0, prog_row),
            $sformatf("resumed program reports its FAIL (%s, status %02h)", evt.status.name(), status));
    end

    // both luns of ce 0 erasing and polled while a read on ce 1 streams its page
    begin
      pnf_seq_op_t      op;
      logic [ROW_W-1:0] read_row;
      longint unsigned  dout_start;
      longint unsigned  dout_span;
      int unsigned      polls;
      int unsigned      chunks;
      bit               streaming;
      read_row = ROW_W'((30 << 8) | 6);
      page = random_page(1500);
      u_phy.target[1].write_page(0, read_row, page);
      send_op(make_op(80, EP_ERASE, 0, 0, 31, 0));
      send_op(make_op(81, EP_ERASE, 0, 1, 32, 0));
      while (!u_phy.target[0].lun[0].busy(u_phy.now) || !u_phy.target[0].lun[1].busy(u_phy.now)) begin
        @(posedge clk);
      end
      repeat (500) @(posedge clk);
      op = make_op(82, EP_READ, 1, 0, 30, 6);
      op.buf_id = 1'b1;
      send_op(op);
      wait_cycle(CYC_DOUT, 1);
      dout_start = u_phy.now;
      polls = 0;
      streaming = 1'b1;
      fork
        begin
          wait_op_evt(82, EP_READ, evt);
          streaming = 1'b0;
        end
        while (streaming) begin
          @(posedge clk);
          if (phy_phase_start && (phy_phase == 0) && (phy_cyc_type == CYC_CMD) && !phy_ce_n[0]
              && (phy_dq_out[7:0] == 8'h78)) begin
            polls++;
          end
        end
      join
      dout_span = u_phy.now - dout_start;
      chunks = (BEATS_PER_PAGE + 255) / 256;
      buffer_read(1'b1);
      check((evt.kind == EVT_DOUT_DONE) && (read_mismatches(page) == 0), "read beside two polled erases");
      check((polls <= chunks + 3) && (dout_span < BEATS_PER_PAGE * 5 / 4 + 1000),
            $sformatf("polls of two busy luns take at most one segment per data chunk (%0d polls, %0d clocks)",
                      polls, dout_span));
      u_phy.target[0].lun[0].busy_until = u_phy.now + 10;
      u_phy.target[0].lun[1].busy_until = u_phy.now + 10;
      wait_op_evt(80, EP_ERASE, evt);
      wait_op_evt(81, EP_ERASE, evt2);
      check((evt.status == ST_SUCCESS) && (evt2.status == ST_SUCCESS), "both polled erases complete");
    end

    // retry step and restore of the reset contents on lun 1 of ce 2
    begin
      pnf_seq_op_t      op;
      logic [ROW_W-1:0] row;
      int unsigned      kept;
      int unsigned      cmds_before [256];
      int unsigned      cmds_after [256];
      row = ROW_W'((1 << 20) | (30 << 8) | 2);
      page = random_page(1400);
      u_phy.target[2].write_page(1, row, page);
      load_program_buffer(1'b0, 1500);
      cmds_before = u_phy.target[2].cmd_count;
      op = make_op(90, EP_RETRY_READ, 2, 1, 30, 2);
      op.retry_step = 4'd3;
      op.slot_mask = 16'h0081;
      send_op(op);
      wait_op_evt(90, EP_RETRY_READ, evt);
      cmds_after = u_phy.target[2].cmd_count;
      buffer_read(1'b0);
      bad = 0;
      kept = 0;
      for (int w = 0; w < BUF_WORDS; w++) begin
        for (int k = 0; k < 8; k++) begin
          if (op.slot_mask[w / WORDS_PER_SLOT]) begin
            bad += (read_back[w][k*32+:32] != page[w*8+k]);
          end else begin
            kept += (read_back[w][k*32+:32] == written[w][k*32+:32]);
          end
        end
      end
      check((evt.kind == EVT_DOUT_DONE) && (landed[90] == 32'h0081) && (bad == 0)
            && (kept == (SLOTS_PER_PAGE - 2) * BEATS_PER_SLOT),
            $sformatf("reset retry read lands only the failed slots (%0d wrong, %0d kept)", bad, kept));
      check((u_phy.target[2].lun[0].features[8'h89] == retry_entry(1'b0, CLUN_W'(5), 4'd3))
            && (u_phy.target[2].lun[1].features[8'h89] == retry_entry(1'b0, CLUN_W'(5), 4'd3))
            && (cmds_after[8'hEF] - cmds_before[8'hEF] == 1) && (cmds_after[8'h30] - cmds_before[8'h30] == 1),
            "reset retry read sets feature 89h of the target to the step's entry, then reads");

      send_op(make_op(91, EP_RETRY_RESTORE, 2, 1, 30, 2));
      wait_op_evt(91, EP_RETRY_RESTORE, evt);
      check((evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS)
            && (u_phy.target[2].lun[0].features[8'h89] == retry_entry(1'b0, CLUN_W'(5), 4'd0))
            && (u_phy.target[2].lun[1].features[8'h89] == retry_entry(1'b0, CLUN_W'(5), 4'd0)),
            "reset restore writes retry entry 0 to feature 89h of the target");
    end

    repeat (200) @(posedge clk);
    check(busy_violations() == 0, $sformatf("nand model saw no command to a busy lun (%0d)", busy_violations()));
    begin
      bit ok;
      ok = 1'b1;
      foreach (evt_op_count[key]) begin
        if (evt_op_count[key] != 1) begin
          ok = 1'b0;
          $display("entry %0d tag %0d has %0d events", key >> TAG_W, key % NUM_TAGS, evt_op_count[key]);
        end
      end
      check(ok, "every op has exactly one terminal event");
    end

    check(u_phy.total_errors() == 0, $sformatf("phy and nand models saw no error (%0d)", u_phy.total_errors()));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    wait (now == WATCHDOG);
    $display("FAIL chan watchdog at %0d clocks", now);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

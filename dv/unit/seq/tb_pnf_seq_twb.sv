module tb_pnf_seq_twb;
  import pnf_pkg::*;
  import pnf_seq_pkg::*;
  import pnf_seq_default_pkg::*;
  import pnf_nand_model_pkg::*;

  localparam int unsigned NUM_CE = RING_NUM_CE;
  localparam longint unsigned WATCHDOG = 2_000_000;

  // programs behind the reset contents, the lun-scope forms in bank 1
  localparam int unsigned PC_SUSPEND = 52;
  localparam int unsigned PC_RESUME = 57;
  localparam int unsigned PC_LUN_RESET = 64;
  localparam int unsigned PC_LUN_FEATURE = 68;
  localparam int unsigned PC_LUN_RETRY = 72;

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
      $display("PASS twb %s", name);
    end else begin
      failed++;
      $display("FAIL twb %s", name);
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
      PC_LUN_RESET + 0: return mi_cmd(8'hFA);
      PC_LUN_RESET + 1: return mi_addr(ADDR_ROW, 8'h00);
      PC_LUN_RESET + 2: return mi_wait(TO_RESET);
      PC_LUN_FEATURE + 0: return mi_feature(8'hD5, 8'h00, FPARAM_OPERAND, 1'b1);
      PC_LUN_FEATURE + 1: return mi_wait(TO_FEATURE);
      PC_LUN_RETRY + 0: return mi_feature(8'hD5, RETRY_FEATURE, FPARAM_RETRY_STEP, 1'b1);
      PC_LUN_RETRY + 1: return mi_wait(TO_FEATURE);
      PC_LUN_RETRY + 2: return mi_cmd(8'h00);
      PC_LUN_RETRY + 3: return mi_addr(ADDR_FULL, 8'h00);
      PC_LUN_RETRY + 4: return mi_cmd(8'h30);
      PC_LUN_RETRY + 5: return mi_wait(TO_READ);
      PC_LUN_RETRY + 6: return mi_dout(DOUT_FAILED);
      default: return default_mi(pc);
    endcase
  endfunction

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

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_seq_evt_ready <= 1'b0;
      dmover_seq_evt_ready <= 1'b0;
    end else begin
      sched_seq_evt_ready <= ($urandom_range(99) < 80);
      dmover_seq_evt_ready <= ($urandom_range(99) < 80);
      if (seq_sched_evt_valid && sched_seq_evt_ready) begin
        evt_log.push_back(seq_sched_evt);
      end
      if (seq_dmover_evt_valid && dmover_seq_evt_ready && (seq_dmover_evt.kind == DM_SLOT_LANDED)) begin
        landed[seq_dmover_evt.tag] = (landed.exists(seq_dmover_evt.tag) ? landed[seq_dmover_evt.tag] : 0)
                                     | (1 << seq_dmover_evt.slot);
      end
    end
  end

  // page buffer access through the data-mover port
  logic [WORD_BITS-1:0] read_back [BUF_WORDS];
  logic [WORD_BITS-1:0] written [BUF_WORDS];

  task automatic buffer_write(input bit b, input int unsigned seed);
    for (int w = 0; w < BUF_WORDS; w++) begin
      @(negedge clk);
      dmover_pbuf_valid = 1'b1;
      dmover_pbuf_req.we = 1'b1;
      dmover_pbuf_req.buf_id = b;
      dmover_pbuf_req.addr = BUF_ADDR_W'(w);
      for (int k = 0; k < 8; k++) begin
        dmover_pbuf_req.wdata[k*32+:32] = $urandom(seed + w * 8 + k);
        written[w][k*32+:32] = $urandom(seed + w * 8 + k);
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

  function automatic page_t random_page(input int unsigned seed);
    page_t data;
    data = new[PAGE_ARRAY_BYTES / 4];
    foreach (data[i]) begin
      data[i] = $urandom(seed + i);
    end
    return data;
  endfunction

  // beats of the last buffer read, in the slots of a mask, that differ from a page
  function automatic int unsigned read_mismatches(input page_t want, input logic [SLOTS_PER_PAGE-1:0] mask);
    int unsigned count;
    count = 0;
    for (int w = 0; w < BUF_WORDS; w++) begin
      for (int k = 0; k < 8; k++) begin
        if (mask[w / WORDS_PER_SLOT] && (read_back[w][k*32+:32] != want[w*8+k])) begin
          count++;
        end
      end
    end
    return count;
  endfunction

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

  function automatic pnf_seq_op_t make_op(input int unsigned tag, input pnf_entry_e entry,
                                          input int unsigned ce, input int unsigned lun,
                                          input int unsigned block, input int unsigned page,
                                          input bit bank);
    pnf_seq_op_t op;
    op = '0;
    op.tag = TAG_W'(tag);
    op.entry = entry;
    op.lun = CLUN_W'(ce * 2 + lun);
    op.block = BLOCK_W'(block);
    op.page = PAGE_W'(page);
    op.epoch = EPOCH_W'(bank);
    op.slot_mask = '1;
    return op;
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input int unsigned lun, input int unsigned block,
                                               input int unsigned page);
    return ROW_W'((lun << 20) | (block << 8) | page);
  endfunction

  function automatic int unsigned busy_violations();
    int unsigned sum;
    sum = 0;
    for (int c = 0; c < NUM_CE; c++) begin
      sum += u_phy.target[c].busy_errors;
    end
    return sum;
  endfunction

  // cases
  typedef enum int {
    CASE_READ,
    CASE_PROGRAM,
    CASE_ERASE,
    CASE_RESET,
    CASE_SUSPEND,
    CASE_RESUME,
    CASE_FEATURE,
    CASE_RETRY
  } case_e;

  typedef enum int {
    MATE_IDLE,
    MATE_BUSY,
    MATE_ENDS_IN_GAP
  } mate_e;

  localparam int unsigned T_WB = 32;

  // The mate's erase is cut short so that it ends halfway through the t_wb gap of the armed
  // busy start, while R/B# still hides the new busy time.
  bit              trigger_armed;
  int unsigned     trigger_ce;
  int unsigned     trigger_lun;
  bit              trigger_fired;
  longint unsigned trigger_at;

  always @(negedge clk) begin
    pnf_nand_lun die;
    if (trigger_armed) begin
      die = u_phy.target[trigger_ce].lun[trigger_lun];
      if (die.busy(u_phy.now) && (die.busy_until != trigger_at)) begin
        trigger_armed = 1'b0;
        trigger_fired = 1'b1;
        u_phy.target[trigger_ce].lun[1 - trigger_lun].busy_until = u_phy.now + T_WB / 2;
      end
    end
  end

  task automatic arm_trigger(input int unsigned ce, input int unsigned lun, input mate_e mate);
    trigger_fired = 1'b0;
    trigger_ce = ce;
    trigger_lun = lun;
    trigger_at = u_phy.target[ce].lun[lun].busy_until;
    trigger_armed = (mate == MATE_ENDS_IN_GAP);
  endtask

  task automatic wait_busy(input int unsigned ce, input int unsigned lun);
    while (!u_phy.target[ce].lun[lun].busy(u_phy.now)) begin
      @(posedge clk);
    end
  endtask

  // a long busy time of the lun is cut to a few thousand clocks once the trigger has fired
  task automatic cut_busy(input int unsigned ce, input int unsigned lun);
    wait_busy(ce, lun);
    while (trigger_armed) begin
      @(posedge clk);
    end
    if (u_phy.target[ce].lun[lun].busy_until > u_phy.now + 3000) begin
      u_phy.target[ce].lun[lun].busy_until = u_phy.now + 3000;
    end
  endtask

  task automatic run_case(input case_e kind, input mate_e mate, input int unsigned number);
    int unsigned      ce;
    int unsigned      lun;
    int unsigned      tag;
    bit               bank;
    bit               ok;
    string            what;
    pnf_seq_op_t      op;
    pnf_seq_evt_t     evt;
    pnf_seq_evt_t     mate_evt;
    page_t            page;
    int unsigned      busy_before;
    int unsigned      errors_before;
    pnf_nand_target   die;
    ce = int'(kind);
    lun = (mate == MATE_BUSY) ? 1 : 0;
    tag = 10 * number;
    // target-scope forms only while the mate is idle
    bank = (mate != MATE_IDLE);
    die = u_phy.target[ce];
    what = $sformatf("%s with the ce mate %s", kind.name(), mate.name());
    busy_before = busy_violations();
    errors_before = u_phy.total_errors();
    ok = 1'b1;

    // mate erase, long enough to outlast the case unless it is cut
    if (mate != MATE_IDLE) begin
      send_op(make_op(tag + 9, EP_ERASE, ce, 1 - lun, 90, 0, bank));
      wait_busy(ce, 1 - lun);
      repeat (200) @(posedge clk);
    end

    unique case (kind)
      CASE_READ: begin
        page = random_page(number * 1000);
        die.write_page(lun, row_of(lun, 10, 3), page);
        op = make_op(tag, EP_READ, ce, lun, 10, 3, bank);
        op.buf_id = 1'b1;
        arm_trigger(ce, lun, mate);
        send_op(op);
        wait_op_evt(tag, EP_READ, evt);
        buffer_read(1'b1);
        ok = (evt.kind == EVT_DOUT_DONE) && (read_mismatches(page, '1) == 0);
      end
      CASE_PROGRAM: begin
        buffer_write(1'b0, number * 1000);
        arm_trigger(ce, lun, mate);
        send_op(make_op(tag, EP_PROGRAM, ce, lun, 11, 4, bank));
        wait_op_evt(tag, EP_PROGRAM, evt);
        ok = (evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS)
             && (program_mismatches(die.read_page(lun, row_of(lun, 11, 4))) == 0);
      end
      CASE_ERASE: begin
        die.write_page(lun, row_of(lun, 12, 0), random_page(number));
        arm_trigger(ce, lun, mate);
        send_op(make_op(tag, EP_ERASE, ce, lun, 12, 0, bank));
        cut_busy(ce, lun);
        wait_op_evt(tag, EP_ERASE, evt);
        ok = (evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS) && !die.page_written(lun, row_of(lun, 12, 0));
      end
      CASE_RESET: begin
        int unsigned resets;
        resets = die.cmd_count[bank ? 8'hFA : 8'hFF];
        arm_trigger(ce, lun, mate);
        send_op(make_op(tag, EP_RESET, ce, lun, 0, 0, bank));
        wait_op_evt(tag, EP_RESET, evt);
        ok = (evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS)
             && (die.cmd_count[bank ? 8'hFA : 8'hFF] == resets + 1) && !die.lun[lun].busy(u_phy.now);
      end
      CASE_SUSPEND, CASE_RESUME: begin
        pnf_seq_evt_t suspend_evt;
        pnf_seq_evt_t read_evt;
        page = random_page(number * 1000);
        die.write_page(lun, row_of(lun, 13, 5), page);
        die.write_page(lun, row_of(lun, 14, 0), random_page(number));
        send_op(make_op(tag, EP_ERASE, ce, lun, 14, 0, bank));
        wait_busy(ce, lun);
        repeat (300) @(posedge clk);
        if (kind == CASE_SUSPEND) begin
          arm_trigger(ce, lun, mate);
        end
        send_op(make_op(tag, EP_SUSPEND, ce, lun, 14, 0, bank));
        op = make_op(tag + 1, EP_READ, ce, lun, 13, 5, bank);
        op.buf_id = 1'b1;
        send_op(op);
        wait_op_evt(tag, EP_SUSPEND, suspend_evt);
        wait_op_evt(tag + 1, EP_READ, read_evt);
        buffer_read(1'b1);
        if (kind == CASE_RESUME) begin
          arm_trigger(ce, lun, mate);
        end
        send_op(make_op(tag, EP_RESUME, ce, lun, 14, 0, bank));
        while (die.lun[lun].kind != KIND_ERASE) begin
          @(posedge clk);
        end
        cut_busy(ce, lun);
        wait_op_evt(tag, EP_ERASE, evt);
        ok = (suspend_evt.kind == EVT_SUSPENDED) && (read_evt.kind == EVT_DOUT_DONE)
             && (read_mismatches(page, '1) == 0) && (die.lun[lun].read_started_at > die.lun[lun].suspend_ready_at)
             && (evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS) && !die.page_written(lun, row_of(lun, 14, 0));
      end
      CASE_FEATURE: begin
        op = make_op(tag, EP_FEATURE, ce, lun, 0, 0, bank);
        op.feat_addr = 8'h91;
        op.feat_param = 32'h0102_0300 | number;
        arm_trigger(ce, lun, mate);
        send_op(op);
        wait_op_evt(tag, EP_FEATURE, evt);
        ok = (evt.kind == EVT_DONE) && (evt.status == ST_SUCCESS)
             && die.lun[lun].features.exists(8'h91) && (die.lun[lun].features[8'h91] == op.feat_param)
             && (bank || (die.lun[1 - lun].features[8'h91] == op.feat_param));
      end
      default: begin
        logic [RETRY_STEP_W-1:0] step;
        logic [31:0]             entry;
        step = RETRY_STEP_W'(2 + number % 4);
        entry = retry_entry(bank, CLUN_W'(ce * 2 + lun), step);
        page = random_page(number * 1000);
        die.write_page(lun, row_of(lun, 15, 6), page);
        op = make_op(tag, EP_RETRY_READ, ce, lun, 15, 6, bank);
        op.retry_step = step;
        op.slot_mask = 16'h8421;
        op.buf_id = 1'b1;
        arm_trigger(ce, lun, mate);
        send_op(op);
        wait_op_evt(tag, EP_RETRY_READ, evt);
        buffer_read(1'b1);
        ok = (evt.kind == EVT_DOUT_DONE) && (landed[tag] == 32'h8421) && (read_mismatches(page, 16'h8421) == 0)
             && (die.lun[lun].features[RETRY_FEATURE] == entry)
             && (bank || (die.lun[1 - lun].features[RETRY_FEATURE] == entry));
      end
    endcase
    trigger_armed = 1'b0;

    // the mate's erase ends
    if (mate != MATE_IDLE) begin
      if (mate == MATE_BUSY) begin
        ok &= die.lun[1 - lun].busy(u_phy.now);
        die.lun[1 - lun].busy_until = u_phy.now + 10;
      end else begin
        ok &= trigger_fired;
      end
      wait_op_evt(tag + 9, EP_ERASE, mate_evt);
      ok &= (mate_evt.kind == EVT_DONE) && (mate_evt.status == ST_SUCCESS);
    end
    repeat (100) @(posedge clk);
    check(ok, $sformatf("%s: the operation's result", what));
    check((busy_violations() == busy_before) && (u_phy.total_errors() == errors_before),
          $sformatf("%s: no cycle but status, reset or suspend reaches the busy lun (%0d busy, %0d model errors)",
                    what, busy_violations() - busy_before, u_phy.total_errors() - errors_before));
  endtask

  initial begin
    rst_n = 1'b0;
    now = 0;
    cfg_init_done = 1'b0;
    cfg_ce_enable = '1;
    sched_seq_valid = 1'b0;
    sched_seq_op = '0;
    dmover_pbuf_valid = 1'b0;
    dmover_pbuf_req = '0;
    trigger_armed = 1'b0;
    for (int b = 0; b < 2; b++) begin
      cfg_profile[b] = default_profile();
      cfg_entries[b] = default_entries();
      cfg_entries[b][EP_SUSPEND] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_SUSPEND)};
      cfg_entries[b][EP_RESUME] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_RESUME)};
    end
    cfg_entries[1][EP_RESET] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_LUN_RESET)};
    cfg_entries[1][EP_FEATURE] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_LUN_FEATURE)};
    cfg_entries[1][EP_RETRY_READ] = '{valid: 1'b1, target_scope: 1'b0, pc: SEQ_PC_W'(PC_LUN_RETRY)};
    void'($urandom(23));
    repeat (5) @(posedge clk);
    // every new busy time shows on R/B# only in the last clock of t_wb
    u_phy.rb_drop_clock = 16'hFFFF;
    u_phy.times.t_r = 2000;
    u_phy.times.t_prog = 3000;
    u_phy.times.t_bers = 200_000;
    u_phy.times.t_susp = 600;
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    cfg_init_done = 1'b1;
    while (!seq_init_done) begin
      @(posedge clk);
    end
    check((u_phy.total_errors() == 0) && (cfg_profile[0].t_wb == T_WB), "init resets accepted by the nand model");

    for (int k = 0; k <= int'(CASE_RETRY); k++) begin
      for (int m = 0; m <= int'(MATE_ENDS_IN_GAP); m++) begin
        run_case(case_e'(k), mate_e'(m), 1 + k * 3 + m);
      end
    end

    check((u_phy.rb_drops > 0) && (u_phy.rb_drops_last == u_phy.rb_drops),
          $sformatf("r/b# dropped in the last clock of t_wb for every new busy time (%0d of %0d)",
                    u_phy.rb_drops_last, u_phy.rb_drops));
    check(u_phy.total_errors() == 0, $sformatf("phy and nand models saw no error (%0d)", u_phy.total_errors()));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    wait (now == WATCHDOG);
    $display("FAIL twb watchdog at %0d clocks", now);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

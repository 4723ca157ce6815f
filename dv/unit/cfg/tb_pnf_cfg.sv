`timescale 1ns / 1ps

module tb_pnf_cfg;

  import pnf_pkg::*;

  localparam int unsigned NUM_CH = RING_NUM_CH;
  localparam int unsigned NUM_CE = RING_NUM_CE;
  localparam int unsigned NUM_LUNS = NUM_CH * LUNS_PER_CH;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // register map as documented
  localparam logic [19:0] A_ID = 20'h00000;
  localparam logic [19:0] A_GEOMETRY = 20'h00004;
  localparam logic [19:0] A_GLOBAL_STATUS = 20'h00008;
  localparam logic [19:0] A_SQ_BASE_LO = 20'h00010;
  localparam logic [19:0] A_SQ_BASE_HI = 20'h00014;
  localparam logic [19:0] A_SQ_SIZE = 20'h00018;
  localparam logic [19:0] A_SQ_TAIL = 20'h0001C;
  localparam logic [19:0] A_SQ_HEAD = 20'h00020;
  localparam logic [19:0] A_CQ_BASE_LO = 20'h00030;
  localparam logic [19:0] A_CQ_BASE_HI = 20'h00034;
  localparam logic [19:0] A_CQ_SIZE = 20'h00038;
  localparam logic [19:0] A_CQ_HEAD = 20'h0003C;
  localparam logic [19:0] A_CQ_TAIL = 20'h00040;
  localparam logic [19:0] A_IRQ_CTRL = 20'h00050;
  localparam logic [19:0] A_IRQ_TIMER = 20'h00054;
  localparam logic [19:0] A_IRQ_STATUS = 20'h00058;

  localparam logic [19:0] UNMAPPED [21] = '{
    20'h0000C, 20'h00024, 20'h0005C, 20'h000FC, 20'h00100, 20'h00800, 20'h01014,
    20'h010FC, 20'h01100, 20'h02000, 20'h04FFC, 20'h04800, 20'h08000, 20'h0FFFC,
    20'h20000, 20'hFFFFC, 20'h1007C, 20'h100A0, 20'h10140, 20'h10400, 20'h10E00
  };
  // sequence table words of the reset contents that depend on the 128-word format, typed from the
  // specification
  localparam int RESET_PCS [17] = '{2, 9, 15, 44, 49, 51, 117, 118, 119, 120, 121, 122, 123, 124, 125, 126, 127};
  localparam logic [31:0] RESET_WORDS [17] = '{
    32'h10A9_3230, 32'h10AD_1110, 32'h10B2_60D0, 32'h1083_3030, 32'h108A_1010, 32'h1090_D0D0,
    32'h7001_89EF, 32'h5000_0004, 32'h1000_0000, 32'h2000_0000, 32'h1000_0030, 32'h5000_0000,
    32'h4000_0100, 32'h0000_0000, 32'h7002_89EF, 32'h5000_0004, 32'h0000_0000
  };
  localparam pnf_lun_limits_t LIMITS_RESET = '{suspend_limit: 3, reads_per_suspend: 2, bypass_limit: 4};
  localparam pnf_lun_limits_t LIMITS_ONES = '{suspend_limit: 7, reads_per_suspend: 7, bypass_limit: 15};

  function automatic logic [19:0] a_ch(int ch, int offset);
    return 20'h01000 + 20'(ch * 32) + 20'(offset);
  endfunction

  function automatic logic [19:0] a_lun(int glun, int offset);
    return 20'h04000 + 20'(glun * 16) + 20'(offset);
  endfunction

  function automatic logic [19:0] a_bank(int ch, int active, int word);
    return 20'h10000 + 20'(ch * 'h2000) + 20'(active * 'h1000) + 20'(word * 4);
  endfunction

  // writable bits of each bank word, zero where unmapped
  function automatic logic [31:0] bank_mask(int word);
    if (word < 'h14) return 32'h0000_3FFF;
    if (word < 'h1A) return 32'h0000_FFFF;
    if (word == 'h1A) return 32'h0000_1F0F;
    if (word == 'h1B) return 32'h0000_0007;
    if (word == 'h1C) return 32'h0000_000F;
    if (word == 'h1D) return 32'h073F_3F07;
    if (word == 'h1E) return 32'h001F_FFFF;
    if (word >= 'h20 && word < 'h28) return 32'h00FF_FFFF;
    if (word >= 'h40 && word < 'h50) return 32'h8000_017F;
    if (word >= 'h80 && word < 'h100) return 32'hFFFF_FFFF;
    if (word >= 'h200 && word < 'h300) return 32'hFFFF_FFFF;
    if (word >= 'h300 && word < 'h380) return 32'hFFFF_FFFF;
    return 32'h0;
  endfunction

  // stored value of an accepted bank write
  function automatic logic [31:0] bank_stored(int word, logic [31:0] value);
    logic [31:0] v;
    v = value & bank_mask(word);
    if (word == 'h1D && v[26:24] == 3'd7) v[26:24] = 3'd6;
    return v;
  endfunction

  // profile fields as register words
  function automatic logic [31:0] profile_word(pnf_profile_t p, logic [3:0] retry_len, int word);
    logic [31:0] v;
    v = '0;
    if (word < 'h14) begin
      v[7:0] = p.cyc[word / 4][word % 4].count;
      v[13:8] = p.cyc[word / 4][word % 4].vec;
    end else if (word == 'h14) v[15:0] = p.t_wb;
    else if (word == 'h15) v[15:0] = p.t_whr;
    else if (word == 'h16) v[15:0] = p.t_adl;
    else if (word == 'h17) v[15:0] = p.t_ccs;
    else if (word == 'h18) v[15:0] = p.t_rr;
    else if (word == 'h19) v[15:0] = p.poll_interval;
    else if (word == 'h1A) begin
      v[3:0] = p.page_bits;
      v[12:8] = p.block_bits;
    end else if (word == 'h1B) v[2:0] = p.susp_bit;
    else if (word == 'h1C) v[3:0] = retry_len;
    else if (word >= 'h20 && word < 'h28) v[23:0] = p.timeout[word - 'h20];
    return v;
  endfunction

  function automatic logic [31:0] ldpc_word(pnf_ldpc_cfg_t settings);
    logic [31:0] v;
    v = '0;
    v[2:0] = settings.hard_mag;
    v[13:8] = settings.hard_iter_limit;
    v[21:16] = settings.soft_iter_limit;
    v[26:24] = settings.soft_len;
    return v;
  endfunction

  function automatic logic [31:0] entry_word(pnf_entry_t e);
    logic [31:0] v;
    v = '0;
    v[6:0] = e.pc;
    v[8] = e.target_scope;
    v[31] = e.valid;
    return v;
  endfunction

  logic clk;
  logic rst_n;

  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [19:0] s_axil_awaddr;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0]  s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [1:0]  s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [19:0] s_axil_araddr;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0]  s_axil_rresp;

  logic          cfg_init_done;
  pnf_ring_cfg_t cfg_ring;
  logic          cfg_sq_doorbell_valid;
  logic [15:0]   cfg_sq_doorbell_tail;
  logic          cfg_cq_doorbell_valid;
  logic [15:0]   cfg_cq_doorbell_head;
  logic [15:0]   ring_cfg_sq_head;
  logic [15:0]   ring_cfg_cq_tail;
  pnf_irq_cfg_t  cfg_irq;
  logic          cfg_irq_clear;
  logic          fe_cfg_irq_status;
  logic [8:0]    fe_cfg_tags_free;

  logic             [NUM_CH-1:0]                   cfg_ch_offline;
  logic             [NUM_CH-1:0]                   cfg_ch_abort;
  logic             [NUM_CH-1:0][NUM_CE-1:0]       cfg_ch_ce_enable;
  logic             [NUM_CH-1:0]                   cfg_ch_wp;
  logic             [NUM_CH-1:0][EPOCH_W-1:0]      cfg_ch_epoch;
  pnf_profile_t     [NUM_CH-1:0][1:0]              cfg_ch_profile;
  pnf_entry_table_t [NUM_CH-1:0][1:0]              cfg_ch_entries;
  logic             [NUM_CH-1:0][1:0][RETRY_STEP_W-1:0] cfg_ch_retry_len;
  pnf_ldpc_cfg_t    [NUM_CH-1:0][1:0]                   cfg_ch_ldpc;
  logic             [NUM_CH-1:0]                   seq_cfg_init_done;
  logic [NUM_CH-1:0]                   seq_cfg_mi_req;
  logic [NUM_CH-1:0]                   seq_cfg_mi_bank;
  logic [NUM_CH-1:0][SEQ_PC_W-1:0]     seq_cfg_mi_pc;
  logic [NUM_CH-1:0][31:0]             cfg_seq_mi_data;
  logic [NUM_CH-1:0]                   seq_cfg_retry_req;
  logic [NUM_CH-1:0]                   seq_cfg_retry_soft;
  logic [NUM_CH-1:0]                   seq_cfg_retry_bank;
  logic [NUM_CH-1:0][CLUN_W-1:0]       seq_cfg_retry_lun;
  logic [NUM_CH-1:0][RETRY_STEP_W-1:0] seq_cfg_retry_step;
  logic [NUM_CH-1:0][31:0]             cfg_seq_retry_data;
  logic [NUM_CH-1:0][1:0]              sched_cfg_bank_busy;
  logic [NUM_CH-1:0]                   sched_cfg_sweep_busy;
  pnf_lun_limits_t [NUM_LUNS-1:0]       cfg_lun_limits;
  logic            [NUM_LUNS-1:0]       cfg_lun_clear_failed;
  logic            [NUM_LUNS-1:0]       sched_cfg_lun_failed;
  logic            [NUM_LUNS-1:0][15:0] cmpl_cfg_err_count;
  logic            [NUM_LUNS-1:0][15:0] cmpl_cfg_soft_count;

  pnf_cfg #(
    .NUM_CH(NUM_CH),
    .NUM_CE(NUM_CE)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awprot        (3'd0),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_arprot        (3'd0),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .cfg_init_done        (cfg_init_done),
    .cfg_ring             (cfg_ring),
    .cfg_sq_doorbell_valid(cfg_sq_doorbell_valid),
    .cfg_sq_doorbell_tail (cfg_sq_doorbell_tail),
    .cfg_cq_doorbell_valid(cfg_cq_doorbell_valid),
    .cfg_cq_doorbell_head (cfg_cq_doorbell_head),
    .ring_cfg_sq_head     (ring_cfg_sq_head),
    .ring_cfg_cq_tail     (ring_cfg_cq_tail),
    .cfg_irq              (cfg_irq),
    .cfg_irq_clear        (cfg_irq_clear),
    .fe_cfg_irq_status    (fe_cfg_irq_status),
    .fe_cfg_tags_free     (fe_cfg_tags_free),
    .cfg_ch_offline       (cfg_ch_offline),
    .cfg_ch_abort         (cfg_ch_abort),
    .cfg_ch_ce_enable     (cfg_ch_ce_enable),
    .cfg_ch_wp            (cfg_ch_wp),
    .cfg_ch_epoch         (cfg_ch_epoch),
    .cfg_ch_profile       (cfg_ch_profile),
    .cfg_ch_entries       (cfg_ch_entries),
    .cfg_ch_retry_len     (cfg_ch_retry_len),
    .cfg_ch_ldpc          (cfg_ch_ldpc),
    .seq_cfg_init_done    (seq_cfg_init_done),
    .seq_cfg_mi_req       (seq_cfg_mi_req),
    .seq_cfg_mi_bank      (seq_cfg_mi_bank),
    .seq_cfg_mi_pc        (seq_cfg_mi_pc),
    .cfg_seq_mi_data      (cfg_seq_mi_data),
    .seq_cfg_retry_req    (seq_cfg_retry_req),
    .seq_cfg_retry_soft   (seq_cfg_retry_soft),
    .seq_cfg_retry_bank   (seq_cfg_retry_bank),
    .seq_cfg_retry_lun    (seq_cfg_retry_lun),
    .seq_cfg_retry_step   (seq_cfg_retry_step),
    .cfg_seq_retry_data   (cfg_seq_retry_data),
    .sched_cfg_bank_busy  (sched_cfg_bank_busy),
    .sched_cfg_sweep_busy (sched_cfg_sweep_busy),
    .cfg_lun_limits       (cfg_lun_limits),
    .cfg_lun_clear_failed (cfg_lun_clear_failed),
    .sched_cfg_lun_failed (sched_cfg_lun_failed),
    .cmpl_cfg_err_count   (cmpl_cfg_err_count),
    .cmpl_cfg_soft_count  (cmpl_cfg_soft_count)
  );

  `include "bench_check.svh"

  task automatic settle();
    repeat (2) @(posedge clk);
  endtask

  // reference state
  logic [31:0] bank_model [NUM_CH][2][1024];
  logic [7:0]  epoch_model [NUM_CH];
  bit          handshake_random = 1'b1;

  function automatic void model_reset();
    pnf_profile_t profile;
    pnf_entry_table_t entries;
    profile = pnf_seq_default_pkg::default_profile();
    entries = pnf_seq_default_pkg::default_entries();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      epoch_model[ch] = '0;
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < 1024; w++) begin
          bank_model[ch][b][w] = '0;
        end
        for (int w = 0; w < 'h28; w++) begin
          bank_model[ch][b][w] = profile_word(profile, 4'd0, w);
        end
        // hard magnitude 4, hard limit 10, soft limit 40
        bank_model[ch][b]['h1D] = 32'h0028_0A04;
        bank_model[ch][b]['h1E] = 32'h0005_3977;
        for (int e = 0; e < NUM_ENTRIES; e++) begin
          bank_model[ch][b]['h40 + e] = entry_word(entries[e]);
        end
        for (int pc = 0; pc < SEQ_DEPTH; pc++) begin
          bank_model[ch][b]['h80 + pc] = pnf_seq_default_pkg::default_mi(7'(pc));
        end
      end
    end
  endfunction

  // axi4-lite master
  logic [3:0] write_strobe = 4'hF;

  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data, output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    aw_delay = handshake_random ? $urandom_range(0, 2) : 0;
    w_delay = handshake_random ? $urandom_range(0, 2) : 0;
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr <= addr;
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata <= data;
        s_axil_wstrb <= write_strobe;
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    s_axil_bready <= handshake_random ? 1'($urandom_range(0, 1)) : 1'b1;
    forever begin
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        break;
      end
      s_axil_bready <= handshake_random ? 1'($urandom_range(0, 1)) : 1'b1;
    end
    s_axil_bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp);
    if (handshake_random) repeat ($urandom_range(0, 1)) @(posedge clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= addr;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= handshake_random ? 1'($urandom_range(0, 1)) : 1'b1;
    forever begin
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        break;
      end
      s_axil_rready <= handshake_random ? 1'($urandom_range(0, 1)) : 1'b1;
    end
    s_axil_rready <= 1'b0;
  endtask

  task automatic expect_read(string name, logic [19:0] addr, logic [31:0] value,
                             logic [1:0] exp_resp = OKAY);
    logic [31:0] data;
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(name, (resp == exp_resp) && (data == value),
          $sformatf("addr %05h got %08h/%0d expected %08h/%0d", addr, data, resp, value, exp_resp));
  endtask

  task automatic expect_write(string name, logic [19:0] addr, logic [31:0] value,
                              logic [1:0] exp_resp);
    logic [1:0] resp;
    axi_write(addr, value, resp);
    check(name, resp == exp_resp,
          $sformatf("addr %05h data %08h got resp %0d expected %0d", addr, value, resp, exp_resp));
  endtask

  // one write or read with fixed handshakes, in clocks from the address to the response
  task automatic timed_write(input logic [19:0] addr, input logic [31:0] data, output logic [1:0] resp,
                             output int clocks);
    longint unsigned start;
    start = cycle;
    axi_write(addr, data, resp);
    clocks = int'(cycle - start);
  endtask

  task automatic timed_read(input logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp,
                            output int clocks);
    longint unsigned start;
    start = cycle;
    axi_read(addr, data, resp);
    clocks = int'(cycle - start);
  endtask

  // bank window against the model
  function automatic int model_bank(int ch, int active);
    return active ? int'(epoch_model[ch][0]) : int'(!epoch_model[ch][0]);
  endfunction

  task automatic check_bank_outputs(string name, int ch);
    bit ok;
    ok = 1'b1;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < 'h28; w++) begin
        if (bank_mask(w) != 0 && w != 'h1D && w != 'h1E &&
            profile_word(cfg_ch_profile[ch][b], cfg_ch_retry_len[ch][b], w) != bank_model[ch][b][w]) begin
          ok = 1'b0;
        end
      end
      if (ldpc_word(cfg_ch_ldpc[ch][b]) != bank_model[ch][b]['h1D]) ok = 1'b0;
      if (32'(cfg_ch_ldpc[ch][b].soft_mag) != bank_model[ch][b]['h1E]) ok = 1'b0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (entry_word(cfg_ch_entries[ch][b][e]) != bank_model[ch][b]['h40 + e]) ok = 1'b0;
      end
    end
    check(name, ok, $sformatf("channel %0d outputs differ from model", ch));
  endtask

  task automatic read_bank_window(string name, int ch, int active, bit tables);
    logic [31:0] data;
    logic [1:0] resp;
    int errors;
    int b;
    errors = 0;
    b = model_bank(ch, active);
    for (int w = 0; w < 1024; w++) begin
      if (!tables && (w >= 'h80)) break;
      if (bank_mask(w) == 0 && (w % 7 != 0)) continue;
      axi_read(a_bank(ch, active, w), data, resp);
      if (bank_mask(w) == 0) begin
        if (resp != SLVERR) errors++;
      end else if (resp != OKAY || data != bank_model[ch][b][w]) begin
        if (errors < 4) $display("  word %03h bank %0d got %08h expected %08h", w, b, data,
                                 bank_model[ch][b][w]);
        errors++;
      end
    end
    check(name, errors == 0, $sformatf("channel %0d view %0d: %0d errors", ch, active, errors));
  endtask

  // sequencer read ports: random requests, data checked one clock later
  bit          seq_drive = 1'b0;
  int          seq_req_percent = 100;
  bit          seq_active_only = 1'b0;
  bit          seq_shadow_only = 1'b0;
  int          seq_checks = 0;
  int          seq_errors = 0;
  logic [NUM_CH-1:0] mi_req_q;
  logic [NUM_CH-1:0][31:0] mi_exp_q;
  logic [NUM_CH-1:0] retry_req_q;
  logic [NUM_CH-1:0][31:0] retry_exp_q;
  int          soft_lookups = 0;

  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (mi_req_q[ch]) begin
        seq_checks++;
        if (cfg_seq_mi_data[ch] !== mi_exp_q[ch]) seq_errors++;
      end
      if (retry_req_q[ch]) begin
        seq_checks++;
        if (cfg_seq_retry_data[ch] !== retry_exp_q[ch]) seq_errors++;
      end
      mi_req_q[ch] = seq_cfg_mi_req[ch];
      mi_exp_q[ch] = bank_model[ch][seq_cfg_mi_bank[ch]]['h80 + seq_cfg_mi_pc[ch]];
      retry_req_q[ch] = seq_cfg_retry_req[ch];
      if (seq_cfg_retry_soft[ch]) begin
        soft_lookups++;
        retry_exp_q[ch] = bank_model[ch][seq_cfg_retry_bank[ch]]['h300 + {seq_cfg_retry_lun[ch],
                                                                           seq_cfg_retry_step[ch][2:0]}];
      end else begin
        retry_exp_q[ch] = bank_model[ch][seq_cfg_retry_bank[ch]]['h200 + {seq_cfg_retry_lun[ch],
                                                                           seq_cfg_retry_step[ch]}];
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic bank;
      bank = seq_active_only ? epoch_model[ch][0] :
             seq_shadow_only ? !epoch_model[ch][0] : 1'($urandom_range(0, 1));
      // like the sequencer, never two fetches in a row
      seq_cfg_mi_req[ch] <= seq_drive && !seq_cfg_mi_req[ch] && ($urandom_range(0, 99) < seq_req_percent);
      seq_cfg_mi_bank[ch] <= bank;
      seq_cfg_mi_pc[ch] <= 7'($urandom);
      seq_cfg_retry_req[ch] <= seq_drive && !seq_cfg_retry_req[ch] && ($urandom_range(0, 99) < seq_req_percent);
      seq_cfg_retry_bank[ch] <= bank;
      seq_cfg_retry_lun[ch] <= 4'($urandom);
      seq_cfg_retry_step[ch] <= 4'($urandom);
      seq_cfg_retry_soft[ch] <= 1'($urandom);
    end
  end

  // pulse monitors
  int sq_doorbells = 0;
  int cq_doorbells = 0;
  int irq_clears = 0;
  logic [15:0] last_sq_tail;
  logic [15:0] last_cq_head;
  int aborts [NUM_CH];
  int lun_clears [NUM_LUNS];

  always @(posedge clk) begin
    if (cfg_sq_doorbell_valid) begin
      sq_doorbells++;
      last_sq_tail = cfg_sq_doorbell_tail;
    end
    if (cfg_cq_doorbell_valid) begin
      cq_doorbells++;
      last_cq_head = cfg_cq_doorbell_head;
    end
    if (cfg_irq_clear) irq_clears++;
    for (int ch = 0; ch < NUM_CH; ch++) if (cfg_ch_abort[ch]) aborts[ch]++;
    for (int l = 0; l < NUM_LUNS; l++) if (cfg_lun_clear_failed[l]) lun_clears[l]++;
  end

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    int init_cycles;
    bit ready_early;

    void'($urandom(32'h5EED_0C0F));
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    ring_cfg_sq_head = 16'h0005;
    ring_cfg_cq_tail = 16'h0009;
    fe_cfg_irq_status = 1'b0;
    fe_cfg_tags_free = 9'd256;
    seq_cfg_init_done = '0;
    seq_cfg_mi_req = '0;
    seq_cfg_mi_bank = '0;
    seq_cfg_mi_pc = '0;
    seq_cfg_retry_req = '0;
    seq_cfg_retry_bank = '0;
    seq_cfg_retry_lun = '0;
    seq_cfg_retry_step = '0;
    seq_cfg_retry_soft = '0;
    mi_req_q = '0;
    retry_req_q = '0;
    sched_cfg_bank_busy = '0;
    sched_cfg_sweep_busy = '0;
    sched_cfg_lun_failed = '0;
    for (int l = 0; l < NUM_LUNS; l++) cmpl_cfg_err_count[l] = 16'(l * 3 + 1);
    for (int l = 0; l < NUM_LUNS; l++) cmpl_cfg_soft_count[l] = 16'(l * 5 + 2);
    for (int ch = 0; ch < NUM_CH; ch++) aborts[ch] = 0;
    for (int l = 0; l < NUM_LUNS; l++) lun_clears[l] = 0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // reset and init: a read offered in the first clock after reset is held
    rst_n <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr <= A_ID;
    init_cycles = 0;
    ready_early = 1'b0;
    do begin
      @(posedge clk);
      init_cycles++;
      if (!cfg_init_done && (s_axil_arready || s_axil_awready || s_axil_wready)) ready_early = 1'b1;
    end while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    s_axil_rready <= 1'b0;
    check("init_not_ready_early", !ready_early);
    check("init_held_read", s_axil_rdata == 32'h504E_0100 && s_axil_rresp == OKAY);
    check("init_cycles", init_cycles >= 256 && init_cycles <= 300, $sformatf("%0d cycles", init_cycles));
    $display("init took %0d cycles", init_cycles);

    // global reset values
    expect_read("reset_id", A_ID, 32'h504E_0100);
    expect_read("reset_geometry", A_GEOMETRY, 32'h0002_0808);
    expect_read("reset_status", A_GLOBAL_STATUS, 32'h0100_0001);
    seq_cfg_init_done = '1;
    ring_cfg_sq_head = 16'h8005;
    ring_cfg_cq_tail = 16'h8009;
    fe_cfg_tags_free = 9'd17;
    expect_read("status_fields", A_GLOBAL_STATUS, 32'h0011_000F);
    expect_read("sq_head_masked", A_SQ_HEAD, 32'h0000_0005);
    expect_read("cq_tail_masked", A_CQ_TAIL, 32'h0000_0009);
    ring_cfg_sq_head = 16'h0005;
    ring_cfg_cq_tail = 16'h0009;
    expect_read("reset_sq_base_lo", A_SQ_BASE_LO, 0);
    expect_read("reset_sq_base_hi", A_SQ_BASE_HI, 0);
    expect_read("reset_sq_size", A_SQ_SIZE, 0);
    expect_read("reset_sq_tail", A_SQ_TAIL, 0);
    expect_read("reset_cq_base_lo", A_CQ_BASE_LO, 0);
    expect_read("reset_cq_base_hi", A_CQ_BASE_HI, 0);
    expect_read("reset_cq_size", A_CQ_SIZE, 0);
    expect_read("reset_cq_head", A_CQ_HEAD, 0);
    expect_read("reset_irq_ctrl", A_IRQ_CTRL, 0);
    expect_read("reset_irq_timer", A_IRQ_TIMER, 0);
    expect_read("reset_irq_status", A_IRQ_STATUS, 0);
    check("reset_cfg_irq", cfg_irq == '0);
    check("reset_ring", cfg_ring == '0);

    // read-only globals refuse writes
    expect_write("ro_id", A_ID, 32'h1, SLVERR);
    expect_write("ro_geometry", A_GEOMETRY, 32'h1, SLVERR);
    expect_write("ro_status", A_GLOBAL_STATUS, 32'h1, SLVERR);
    expect_write("ro_sq_head", A_SQ_HEAD, 32'h1, SLVERR);
    expect_write("ro_cq_tail", A_CQ_TAIL, 32'h1, SLVERR);
    expect_read("ro_id_kept", A_ID, 32'h504E_0100);

    // unmapped addresses
    foreach (UNMAPPED[i]) begin
      logic [19:0] addr;
      addr = UNMAPPED[i];
      expect_read($sformatf("unmapped_read_%05h", addr), addr, 0, SLVERR);
      expect_write($sformatf("unmapped_write_%05h", addr), addr, 32'hFFFF_FFFF, SLVERR);
    end

    // ring registers
    expect_write("sq_base_lo", A_SQ_BASE_LO, 32'h1234_567F, OKAY);
    expect_read("sq_base_lo_rb", A_SQ_BASE_LO, 32'h1234_5640);
    expect_write("sq_base_hi", A_SQ_BASE_HI, 32'hDEAD_BEEF, OKAY);
    expect_read("sq_base_hi_rb", A_SQ_BASE_HI, 32'hDEAD_BEEF);
    expect_write("cq_base_lo", A_CQ_BASE_LO, 32'hABCD_EF1F, OKAY);
    expect_read("cq_base_lo_rb", A_CQ_BASE_LO, 32'hABCD_EF10);
    expect_write("cq_base_hi", A_CQ_BASE_HI, 32'h0000_0042, OKAY);
    expect_write("sq_size_small", A_SQ_SIZE, 1, SLVERR);
    expect_write("sq_size_large", A_SQ_SIZE, 32'h8001, SLVERR);
    expect_write("sq_size_high_bits", A_SQ_SIZE, 32'h1_0010, SLVERR);
    expect_read("sq_size_unchanged", A_SQ_SIZE, 0);
    expect_write("sq_tail_before_size", A_SQ_TAIL, 0, SLVERR);
    expect_write("sq_size", A_SQ_SIZE, 32'h8000, OKAY);
    expect_write("sq_size2", A_SQ_SIZE, 64, OKAY);
    expect_write("cq_size", A_CQ_SIZE, 2, OKAY);
    expect_write("cq_size2", A_CQ_SIZE, 100, OKAY);
    check("ring_outputs", cfg_ring.sq_base == 64'hDEAD_BEEF_1234_5640 && cfg_ring.sq_size == 64 &&
          cfg_ring.cq_base == 64'h0000_0042_ABCD_EF10 && cfg_ring.cq_size == 100);
    expect_write("sq_tail_range", A_SQ_TAIL, 64, SLVERR);
    settle();
    check("sq_tail_no_pulse", sq_doorbells == 0);
    expect_write("cq_head_range", A_CQ_HEAD, 100, SLVERR);
    expect_write("cq_head", A_CQ_HEAD, 99, OKAY);
    settle();
    check("cq_doorbell_pulse", cq_doorbells == 1 && last_cq_head == 99);
    expect_read("cq_head_rb", A_CQ_HEAD, 99);
    expect_write("sq_tail", A_SQ_TAIL, 63, OKAY);
    settle();
    check("sq_doorbell_pulse", sq_doorbells == 1 && last_sq_tail == 63);
    expect_read("sq_tail_rb", A_SQ_TAIL, 63);
    expect_write("locked_sq_base_lo", A_SQ_BASE_LO, 0, SLVERR);
    expect_write("locked_sq_base_hi", A_SQ_BASE_HI, 0, SLVERR);
    expect_write("locked_sq_size", A_SQ_SIZE, 8, SLVERR);
    expect_write("locked_cq_base_lo", A_CQ_BASE_LO, 0, SLVERR);
    expect_write("locked_cq_base_hi", A_CQ_BASE_HI, 0, SLVERR);
    expect_write("locked_cq_size", A_CQ_SIZE, 8, SLVERR);
    expect_read("locked_sq_size_kept", A_SQ_SIZE, 64);
    expect_write("sq_tail_again", A_SQ_TAIL, 0, OKAY);
    settle();
    check("sq_doorbell_pulse2", sq_doorbells == 2 && last_sq_tail == 0);

    // interrupt registers
    expect_write("irq_ctrl", A_IRQ_CTRL, 32'hFFFF_FFFF, OKAY);
    expect_read("irq_ctrl_rb", A_IRQ_CTRL, 32'h0000_FF01);
    expect_write("irq_timer", A_IRQ_TIMER, 32'hABCD_1234, OKAY);
    expect_read("irq_timer_rb", A_IRQ_TIMER, 32'h0000_1234);
    check("irq_outputs", cfg_irq.enable && cfg_irq.count_threshold == 8'hFF && cfg_irq.timer == 16'h1234);
    fe_cfg_irq_status = 1'b1;
    expect_read("irq_status_rd", A_IRQ_STATUS, 1);
    expect_write("irq_status_w0", A_IRQ_STATUS, 0, OKAY);
    settle();
    check("irq_clear_none", irq_clears == 0);
    expect_write("irq_status_w1c", A_IRQ_STATUS, 1, OKAY);
    settle();
    check("irq_clear_pulse", irq_clears == 1);
    fe_cfg_irq_status = 1'b0;

    // per-lun registers
    for (int l = 0; l < NUM_LUNS; l += 5) begin
      expect_read($sformatf("lun%0d_limits_reset", l), a_lun(l, 0), 32'h0000_0423);
      check($sformatf("lun%0d_limits_out", l), cfg_lun_limits[l] == LIMITS_RESET);
    end
    sched_cfg_lun_failed[77] = 1'b1;
    expect_read("lun77_status", a_lun(77, 4), 32'h0001_0000 | (77 * 3 + 1));
    expect_read("lun76_status", a_lun(76, 4), 76 * 3 + 1);
    cmpl_cfg_err_count[5] = 16'hFFFF;
    expect_read("lun5_status_sat", a_lun(5, 4), 32'h0000_FFFF);
    expect_write("lun_status_ro", a_lun(77, 4), 0, SLVERR);
    expect_write("lun_limits_write", a_lun(100, 0), 32'hFFFF_FFFF, OKAY);
    expect_read("lun_limits_rb", a_lun(100, 0), 32'h0000_0F77);
    check("lun_limits_out", cfg_lun_limits[100] == LIMITS_ONES && cfg_lun_limits[99] == LIMITS_RESET);
    expect_read("lun77_soft", a_lun(77, 12), 77 * 5 + 2);
    expect_read("lun0_soft", a_lun(0, 12), 2);
    cmpl_cfg_soft_count[127] = 16'hFFFF;
    expect_read("lun127_soft_sat", a_lun(127, 12), 32'h0000_FFFF);
    expect_write("lun_soft_ro", a_lun(77, 12), 32'h1234, SLVERR);
    expect_read("lun77_soft_kept", a_lun(77, 12), 77 * 5 + 2);
    expect_read("lun_clear_reads_zero", a_lun(77, 8), 0);
    expect_write("lun_clear_w0", a_lun(77, 8), 0, OKAY);
    settle();
    check("lun_clear_none", lun_clears[77] == 0);
    expect_write("lun_clear_w1", a_lun(77, 8), 1, OKAY);
    settle();
    check("lun_clear_pulse", lun_clears[77] == 1 && lun_clears[76] == 0 && lun_clears[78] == 0);

    // channel control
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_read($sformatf("ch%0d_ctrl_reset", ch), a_ch(ch, 0), 32'h0000_FF00);
      expect_read($sformatf("ch%0d_status_reset", ch), a_ch(ch, 8), 32'h0000_1000);
    end
    check("ctrl_outputs_reset", cfg_ch_offline == '0 && cfg_ch_wp == '0 && cfg_ch_ce_enable == '1 &&
          cfg_ch_epoch == '0);
    expect_write("ch3_ctrl", a_ch(3, 0), 32'hFFFF_A5FF, OKAY);
    expect_read("ch3_ctrl_rb", a_ch(3, 0), 32'h0000_A503);
    check("ch3_ctrl_out", cfg_ch_offline == 8'h08 && cfg_ch_wp == 8'h08 && cfg_ch_ce_enable[3] == 8'hA5 &&
          cfg_ch_ce_enable[2] == 8'hFF);
    sched_cfg_sweep_busy[3] = 1'b1;
    sched_cfg_bank_busy[3] = 2'b11;
    seq_cfg_init_done[3] = 1'b0;
    expect_read("ch3_status", a_ch(3, 8), 32'h0000_0F00);
    sched_cfg_sweep_busy[3] = 1'b0;
    sched_cfg_bank_busy[3] = 2'b00;
    seq_cfg_init_done[3] = 1'b1;
    expect_write("ch3_status_ro", a_ch(3, 8), 0, SLVERR);
    expect_write("ch3_ctrl_back", a_ch(3, 0), 32'h0000_FF00, OKAY);
    expect_write("ch6_abort_w0", a_ch(6, 4), 0, OKAY);
    settle();
    check("abort_none", aborts[6] == 0);
    expect_write("ch6_abort", a_ch(6, 4), 1, OKAY);
    settle();
    check("abort_pulse", aborts[6] == 1 && aborts[5] == 0 && aborts[7] == 0);
    expect_read("ch6_abort_reads_zero", a_ch(6, 4), 0);

    // reset contents of both banks, both views
    for (int ch = 0; ch < NUM_CH; ch++) begin
      check_bank_outputs($sformatf("ch%0d_reset_outputs", ch), ch);
    end
    read_bank_window("ch0_reset_shadow", 0, 0, 1'b1);
    begin
      int errors;
      errors = 0;
      foreach (RESET_WORDS[i]) begin
        axi_read(a_bank(0, i % 2, 'h80 + RESET_PCS[i]), data, resp);
        if (resp != OKAY || data != RESET_WORDS[i]) begin
          errors++;
          $display("  SEQ[%0d] got %08h expected %08h", RESET_PCS[i], data, RESET_WORDS[i]);
        end
      end
      for (int pc = 52; pc <= 116; pc++) begin
        axi_read(a_bank(0, pc % 2, 'h80 + pc), data, resp);
        if (resp != OKAY || data != 0) errors++;
      end
      expect_read("reset_entry_retry_read", a_bank(0, 0, 'h40 + 8), 32'h8000_0175);
      expect_read("reset_entry_retry_restore", a_bank(0, 1, 'h40 + 14), 32'h8000_017D);
      check("reset_contents_typed", errors == 0, $sformatf("%0d words differ", errors));
    end
    read_bank_window("ch0_reset_active", 0, 1, 1'b1);
    read_bank_window("ch7_reset_shadow", 7, 0, 1'b1);
    read_bank_window("ch4_reset_active", 4, 1, 1'b0);

    // writes: shadow accepted, active refused, busy shadow refused
    for (int ch = 0; ch < NUM_CH; ch += 3) begin
      int errors;
      errors = 0;
      for (int k = 0; k < 300; k++) begin
        int w;
        logic [31:0] value;
        int active;
        int busy;
        logic [1:0] exp;
        w = (k < 'h50) ? k : $urandom_range(0, 1023);
        value = $urandom;
        active = ($urandom_range(0, 3) == 0);
        busy = ($urandom_range(0, 5) == 0);
        sched_cfg_bank_busy[ch] = busy ? (epoch_model[ch][0] ? 2'b01 : 2'b10) : 2'b00;
        exp = (bank_mask(w) == 0 || active || busy) ? SLVERR : OKAY;
        axi_write(a_bank(ch, active, w), value, resp);
        if (resp != exp) errors++;
        if (exp == OKAY) bank_model[ch][model_bank(ch, 0)][w] = bank_stored(w, value);
      end
      sched_cfg_bank_busy[ch] = 2'b00;
      check($sformatf("ch%0d_bank_writes", ch), errors == 0, $sformatf("%0d wrong responses", errors));
      check_bank_outputs($sformatf("ch%0d_bank_outputs", ch), ch);
      read_bank_window($sformatf("ch%0d_shadow_after_writes", ch), ch, 0, 1'b1);
      read_bank_window($sformatf("ch%0d_active_after_writes", ch), ch, 1, 1'b1);
    end

    // commit refused while the shadow bank is busy
    sched_cfg_bank_busy[3] = 2'b10;
    expect_write("commit_busy", a_ch(3, 12), 1, SLVERR);
    check("commit_busy_epoch", cfg_ch_epoch[3] == 0);
    sched_cfg_bank_busy[3] = 2'b01;
    expect_write("commit_ok", a_ch(3, 12), 1, OKAY);
    epoch_model[3] = epoch_model[3] + 1;
    check("commit_epoch", cfg_ch_epoch[3] == 1 && cfg_ch_epoch[2] == 0);
    expect_read("commit_status", a_ch(3, 8), 32'h0000_1201);
    expect_write("commit_w0", a_ch(3, 12), 0, OKAY);
    check("commit_w0_epoch", cfg_ch_epoch[3] == 1);
    read_bank_window("ch3_active_after_commit", 3, 1, 1'b1);
    read_bank_window("ch3_shadow_after_commit", 3, 0, 1'b1);
    check_bank_outputs("ch3_outputs_after_commit", 3);

    // the old bank is busy now: copy and writes refused
    sched_cfg_bank_busy[3] = 2'b01;
    expect_write("copy_busy", a_ch(3, 16), 1, SLVERR);
    expect_write("shadow_write_busy", a_bank(3, 0, 'h80), 32'h1, SLVERR);
    read_bank_window("ch3_shadow_after_refused_copy", 3, 0, 1'b1);
    sched_cfg_bank_busy[3] = 2'b00;

    // copy active to shadow, with the sequencer reading the active bank
    seq_active_only = 1'b1;
    seq_req_percent = 60;
    seq_drive = 1'b1;
    begin
      longint unsigned start;
      start = cycle;
      expect_write("copy_ok", a_ch(3, 16), 1, OKAY);
      $display("copy took %0d cycles with 60%% sequencer load", cycle - start);
    end
    for (int w = 0; w < 1024; w++) bank_model[3][model_bank(3, 0)][w] = bank_model[3][model_bank(3, 1)][w];
    seq_drive = 1'b0;
    read_bank_window("ch3_shadow_after_copy", 3, 0, 1'b1);
    check_bank_outputs("ch3_outputs_after_copy", 3);

    // shadow edits after copy, then commit back
    expect_write("after_copy_edit", a_bank(3, 0, 'h200 + 5 * 16 + 3), 32'hCAFE_F00D, OKAY);
    bank_model[3][model_bank(3, 0)]['h200 + 5 * 16 + 3] = 32'hCAFE_F00D;
    expect_write("after_copy_retry_len", a_bank(3, 0, 'h1C), 9, OKAY);
    bank_model[3][model_bank(3, 0)]['h1C] = 9;
    expect_write("after_copy_ldpc", a_bank(3, 0, 'h1D), 32'hFFEA_C2F3, OKAY);
    bank_model[3][model_bank(3, 0)]['h1D] = 32'h062A_0203;
    expect_read("after_copy_ldpc_read", a_bank(3, 0, 'h1D), 32'h062A_0203);
    check("ldpc_active_kept", ldpc_word(cfg_ch_ldpc[3][epoch_model[3][0]])
                              == bank_model[3][epoch_model[3][0]]['h1D]);
    expect_write("commit_back", a_ch(3, 12), 1, OKAY);
    epoch_model[3] = epoch_model[3] + 1;
    check("ldpc_out", ldpc_word(cfg_ch_ldpc[3][epoch_model[3][0]]) == 32'h062A_0203
          && cfg_ch_ldpc[3][epoch_model[3][0]].soft_len == 3'd6
          && cfg_ch_ldpc[3][epoch_model[3][0]].hard_mag == 3'd3
          && cfg_ch_ldpc[3][epoch_model[3][0]].hard_iter_limit == 6'd2
          && cfg_ch_ldpc[3][epoch_model[3][0]].soft_iter_limit == 6'd42);
    expect_read("ldpc_active", a_bank(3, 1, 'h1D), 32'h062A_0203);
    expect_read("retry_entry_active", a_bank(3, 1, 'h200 + 5 * 16 + 3), 32'hCAFE_F00D);
    check("retry_len_out", cfg_ch_retry_len[3][0] == 9 && cfg_ch_retry_len[3][1] == bank_model[3][1]['h1C]);

    // soft settings and soft tables on channel 1
    begin
      int shadow;
      int errors;
      shadow = model_bank(1, 0);
      for (int v = 0; v < 8; v++) begin
        expect_write($sformatf("soft_len_%0d", v), a_bank(1, 0, 'h1D), 32'h0028_0A04 | (v << 24), OKAY);
        expect_read($sformatf("soft_len_%0d_rb", v), a_bank(1, 0, 'h1D),
                    32'h0028_0A04 | ((v > 6 ? 6 : v) << 24));
        check($sformatf("soft_len_%0d_out", v), cfg_ch_ldpc[1][shadow].soft_len == 3'(v > 6 ? 6 : v)
              && cfg_ch_ldpc[1][shadow].hard_mag == 3'd4);
      end
      bank_model[1][shadow]['h1D] = 32'h0628_0A04;
      expect_write("soft_mag_ones", a_bank(1, 0, 'h1E), 32'hFFFF_FFFF, OKAY);
      expect_read("soft_mag_ones_rb", a_bank(1, 0, 'h1E), 32'h001F_FFFF);
      expect_write("soft_mag", a_bank(1, 0, 'h1E), 32'hFFE5_3977 ^ 32'h0000_0FFF, OKAY);
      bank_model[1][shadow]['h1E] = 32'h0005_3688;
      expect_read("soft_mag_rb", a_bank(1, 0, 'h1E), 32'h0005_3688);
      check("soft_mag_out", cfg_ch_ldpc[1][shadow].soft_mag[0] == 3'd0
            && cfg_ch_ldpc[1][shadow].soft_mag[1] == 3'd1 && cfg_ch_ldpc[1][shadow].soft_mag[2] == 3'd2
            && cfg_ch_ldpc[1][shadow].soft_mag[3] == 3'd3 && cfg_ch_ldpc[1][shadow].soft_mag[6] == 3'd1
            && cfg_ch_ldpc[1][shadow].hard_iter_limit == 6'd10);
      expect_read("soft_mag_active_reset", a_bank(1, 1, 'h1E), 32'h0005_3977);
      expect_read("soft_len_active_reset", a_bank(1, 1, 'h1D), 32'h0028_0A04);

      // every entry of every lun, then the refusals
      errors = 0;
      for (int w = 'h300; w < 'h380; w++) begin
        logic [1:0] resp;
        bank_model[1][shadow][w] = {8'(w), 8'(w >> 3), 16'(w * 7)};
        axi_write(a_bank(1, 0, w), bank_model[1][shadow][w], resp);
        if (resp != OKAY) errors++;
      end
      check("soft_table_writes", errors == 0);
      read_bank_window("ch1_soft_shadow", 1, 0, 1'b1);
      read_bank_window("ch1_soft_active_untouched", 1, 1, 1'b1);
      expect_write("soft_entry_active_refused", a_bank(1, 1, 'h300 + 8 * 3 + 2), 32'h1, SLVERR);
      sched_cfg_bank_busy[1] = epoch_model[1][0] ? 2'b01 : 2'b10;
      expect_write("soft_entry_busy_refused", a_bank(1, 0, 'h300 + 8 * 3 + 2), 32'h1, SLVERR);
      expect_write("soft_mag_busy_refused", a_bank(1, 0, 'h1E), 32'h1, SLVERR);
      expect_write("soft_len_busy_refused", a_bank(1, 0, 'h1D), 32'h0100_0000, SLVERR);
      expect_write("soft_commit_busy_refused", a_ch(1, 12), 1, SLVERR);
      sched_cfg_bank_busy[1] = 2'b00;
      read_bank_window("ch1_soft_after_refusals", 1, 0, 1'b1);
      expect_write("soft_entry_7", a_bank(1, 0, 'h300 + 8 * 15 + 7), 32'h7777_0007, OKAY);
      bank_model[1][shadow]['h300 + 8 * 15 + 7] = 32'h7777_0007;

      // commit makes the staged bank the one the lookups and outputs use
      expect_write("soft_commit", a_ch(1, 12), 1, OKAY);
      epoch_model[1] = epoch_model[1] + 1;
      read_bank_window("ch1_soft_active_after_commit", 1, 1, 1'b1);
      check_bank_outputs("ch1_soft_outputs_after_commit", 1);
      check("soft_active_out", cfg_ch_ldpc[1][epoch_model[1][0]].soft_len == 3'd6);

      // copy brings the soft table and soft settings back into the shadow bank
      expect_write("soft_shadow_edit", a_bank(1, 0, 'h300 + 8 * 9 + 4), 32'hDEAD_0094, OKAY);
      expect_write("soft_mag_shadow_edit", a_bank(1, 0, 'h1E), 32'h0000_0001, OKAY);
      expect_write("soft_copy", a_ch(1, 16), 1, OKAY);
      for (int w = 0; w < 1024; w++) bank_model[1][model_bank(1, 0)][w] = bank_model[1][model_bank(1, 1)][w];
      read_bank_window("ch1_soft_shadow_after_copy", 1, 0, 1'b1);
      check_bank_outputs("ch1_soft_outputs_after_copy", 1);

      // a lookup with the soft bit answers from the soft table one clock later, as a retry lookup does
      seq_active_only = 1'b0;
      seq_shadow_only = 1'b0;
      seq_req_percent = 100;
      seq_checks = 0;
      seq_errors = 0;
      soft_lookups = 0;
      seq_drive = 1'b1;
      repeat (400) @(posedge clk);
      seq_drive = 1'b0;
      repeat (2) @(posedge clk);
      check("soft_lookup_timing", seq_errors == 0 && soft_lookups > 200,
            $sformatf("%0d errors in %0d checks, %0d soft lookups", seq_errors, seq_checks, soft_lookups));
    end

    // sequencer ports at full load: every request answered after one clock, and a table read
    // still gets the port
    seq_active_only = 1'b0;
    seq_shadow_only = 1'b1;
    seq_req_percent = 100;
    seq_checks = 0;
    seq_errors = 0;
    seq_drive = 1'b1;
    begin
      int wait_clocks;
      wait_clocks = 0;
      s_axil_arvalid <= 1'b1;
      s_axil_araddr <= a_bank(3, 0, 'h80 + 7);
      do @(posedge clk); while (!s_axil_arready);
      s_axil_arvalid <= 1'b0;
      s_axil_rready <= 1'b1;
      do begin
        @(posedge clk);
        wait_clocks++;
      end while (!s_axil_rvalid && wait_clocks < 200);
      check("table_read_at_full_load", s_axil_rvalid && s_axil_rresp == OKAY &&
            s_axil_rdata == bank_model[3][model_bank(3, 0)]['h80 + 7], $sformatf("%0d clocks", wait_clocks));
      s_axil_rready <= 1'b0;
    end
    seq_shadow_only = 1'b0;
    seq_req_percent = 85;
    for (int k = 0; k < 200; k++) begin
      int ch;
      int active;
      int w;
      ch = $urandom_range(0, NUM_CH - 1);
      active = $urandom_range(0, 1);
      w = ($urandom_range(0, 1) == 1) ? 'h80 + $urandom_range(0, 127) : 'h200 + $urandom_range(0, 255);
      axi_read(a_bank(ch, active, w), data, resp);
      if (resp != OKAY || data != bank_model[ch][model_bank(ch, active)][w]) begin
        seq_errors++;
        $display("  table read ch %0d view %0d word %03h got %08h", ch, active, w, data);
      end
    end
    seq_drive = 1'b0;
    repeat (2) @(posedge clk);
    check("seq_port_latency", seq_errors == 0 && seq_checks > 10000,
          $sformatf("%0d errors in %0d checks", seq_errors, seq_checks));

    // table port under a fetch in every other clock: writes, reads and a copy against their idle times
    handshake_random = 1'b0;
    seq_drive = 1'b0;
    sched_cfg_bank_busy[6] = 2'b00;
    begin
      int idle_write;
      int idle_read;
      int idle_copy;
      int most_write;
      int most_read;
      int clocks;
      logic [31:0] value;
      timed_write(a_bank(6, 0, 'h80 + 60), 32'h1234_0060, resp, idle_write);
      bank_model[6][model_bank(6, 0)]['h80 + 60] = 32'h1234_0060;
      timed_read(a_bank(6, 0, 'h80 + 60), data, resp, idle_read);
      timed_write(a_ch(6, 16), 1, resp, idle_copy);
      for (int w = 0; w < 1024; w++) bank_model[6][model_bank(6, 0)][w] = bank_model[6][model_bank(6, 1)][w];
      $display("idle table write %0d, read %0d, copy %0d clocks", idle_write, idle_read, idle_copy);

      seq_active_only = 1'b1;
      seq_req_percent = 100;
      seq_checks = 0;
      seq_errors = 0;
      seq_drive = 1'b1;
      most_write = 0;
      most_read = 0;
      for (int k = 0; k < 64; k++) begin
        int w;
        repeat ($urandom_range(0, 3)) @(posedge clk);
        w = 'h80 + $urandom_range(0, 127);
        value = $urandom;
        timed_write(a_bank(6, 0, w), value, resp, clocks);
        bank_model[6][model_bank(6, 0)][w] = value;
        if (clocks > most_write) most_write = clocks;
        if (resp != OKAY) seq_errors++;
        repeat ($urandom_range(0, 3)) @(posedge clk);
        timed_read(a_bank(6, $urandom_range(0, 1), w), data, resp, clocks);
        if (clocks > most_read) most_read = clocks;
        if (resp != OKAY) seq_errors++;
      end
      check("table_write_wait", most_write <= idle_write + 1, $sformatf("%0d clocks against %0d idle", most_write, idle_write));
      check("table_read_wait", most_read <= idle_read + 1, $sformatf("%0d clocks against %0d idle", most_read, idle_read));
      check("table_wait_seen", most_write > idle_write && most_read > idle_read);
      read_bank_window("ch6_shadow_after_loaded_writes", 6, 0, 1'b1);

      timed_write(a_ch(6, 16), 1, resp, clocks);
      for (int w = 0; w < 1024; w++) bank_model[6][model_bank(6, 0)][w] = bank_model[6][model_bank(6, 1)][w];
      $display("copy took %0d clocks with a fetch in every other clock", clocks);
      // fetches lengthen a copy by at most one clock for each of its 256 table clocks
      check("copy_bound", resp == OKAY && clocks <= idle_copy + 256,
            $sformatf("%0d clocks against %0d idle", clocks, idle_copy));
      seq_drive = 1'b0;
      repeat (2) @(posedge clk);
      check("fetch_during_table_traffic", seq_errors == 0 && seq_checks > 500,
            $sformatf("%0d errors in %0d checks", seq_errors, seq_checks));
      seq_active_only = 1'b0;
      read_bank_window("ch6_shadow_after_loaded_copy", 6, 0, 1'b1);
      check_bank_outputs("ch6_outputs_after_loaded_copy", 6);
    end
    handshake_random = 1'b1;

    // epoch wraps after 256 commits
    handshake_random = 1'b0;
    for (int k = 0; k < 256; k++) begin
      axi_write(a_ch(5, 12), 1, resp);
      if (resp != OKAY) break;
    end
    check("epoch_wrap", cfg_ch_epoch[5] == 0);

    // partial strobes write the whole word, and address bits 1:0 are ignored
    write_strobe = 4'b0001;
    expect_write("strobe_partial", A_IRQ_TIMER, 32'h0000_ABCD, OKAY);
    write_strobe = 4'hF;
    expect_read("strobe_full_word", A_IRQ_TIMER, 32'h0000_ABCD);
    expect_write("addr_low_bits_write", A_IRQ_TIMER + 20'h3, 32'h0000_5678, OKAY);
    expect_read("addr_low_bits_read", A_IRQ_TIMER + 20'h1, 32'h0000_5678);
    write_strobe = 4'b0000;
    expect_write("strobe_none_bank", a_bank(3, 0, 'h200 + 10), 32'h1357_9BDF, OKAY);
    write_strobe = 4'hF;
    bank_model[3][model_bank(3, 0)]['h200 + 10] = 32'h1357_9BDF;
    expect_read("strobe_none_bank_rb", a_bank(3, 0, 'h200 + 10), 32'h1357_9BDF);

    // a write of 0 to CH_COPY copies nothing
    sched_cfg_bank_busy[3] = 2'b00;
    expect_write("ch3_shadow_edit", a_bank(3, 0, 'h200 + 9), 32'h0BAD_C0DE, OKAY);
    bank_model[3][model_bank(3, 0)]['h200 + 9] = 32'h0BAD_C0DE;
    expect_write("copy_w0", a_ch(3, 16), 0, OKAY);
    expect_read("copy_w0_shadow_kept", a_bank(3, 0, 'h200 + 9), 32'h0BAD_C0DE);

    // a read and a write that wait together are served alternately
    begin
      string order;
      logic [31:0] last_written;
      int read_errors;
      order = "";
      last_written = 32'h0000_1234;
      read_errors = 0;
      expect_write("alternate_init", A_IRQ_TIMER, last_written, OKAY);
      fork
        for (int k = 0; k < 12; k++) begin
          axi_write(A_IRQ_TIMER, 32'(k + 1), resp);
          order = {order, "W"};
          last_written = 32'(k + 1);
        end
        for (int k = 0; k < 12; k++) begin
          logic [31:0] data;
          axi_read(A_IRQ_TIMER, data, resp);
          order = {order, "R"};
          if (data != last_written || resp != OKAY) read_errors++;
        end
      join
      check("alternate_order", order == "WRWRWRWRWRWRWRWRWRWRWRWR" ||
            order == "RWRWRWRWRWRWRWRWRWRWRWRW", order);
      check("alternate_read_data", read_errors == 0, $sformatf("%0d reads", read_errors));
    end

    // reset in mid-traffic, then an access in the first clock after reset
    fork
      begin
        axi_write(a_bank(1, 0, 'h210), 32'h1111_2222, resp);
      end
      begin
        repeat (2) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    model_reset();
    expect_read("after_reset_id", A_ID, 32'h504E_0100);
    expect_read("after_reset_epoch", a_ch(5, 8), 32'h0000_1000);
    expect_read("after_reset_retry", a_bank(1, 0, 'h210), 0);
    expect_read("after_reset_seq", a_bank(3, 1, 'h80), pnf_seq_default_pkg::default_mi(7'd0));
    expect_read("after_reset_sq_size", A_SQ_SIZE, 0);
    expect_write("after_reset_unlocked", A_SQ_BASE_LO, 32'h40, OKAY);

    // reset during a copy, then both banks hold the reset contents again
    expect_write("copy_reset_edit", a_bank(2, 0, 'h200 + 17), 32'h5A5A_A5A5, OKAY);
    expect_write("copy_reset_commit", a_ch(2, 12), 1, OKAY);
    seq_active_only = 1'b1;
    seq_req_percent = 60;
    seq_drive = 1'b1;
    fork
      begin
        axi_write(a_ch(2, 16), 1, resp);
      end
      begin
        repeat (60) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    seq_drive = 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    model_reset();
    expect_read("copy_reset_epoch", a_ch(2, 8), 32'h0000_1000);
    read_bank_window("copy_reset_shadow", 2, 0, 1'b1);
    read_bank_window("copy_reset_active", 2, 1, 1'b1);
    check_bank_outputs("copy_reset_outputs", 2);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS pnf_cfg");
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
